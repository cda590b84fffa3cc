// =============================================================================
// hd_rate_source.sv
// Block contributions of the rate stage's dry runs
// =============================================================================

module hd_rate_source
  import hd_pkg::*;
  import hd_t2_pkg::*;
  import hd_rate_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        flush,
    // sweep settings, steady during a walk
    input  hd_rate_sweep_e                              sweep,
    input  logic                                        commit,
    input  logic                   [THRESH_W-1:0]       threshold,
    input  logic                   [   BLOCK_W:0]       fill_from,
    input  logic                   [   LEN_W-1:0]       cut_count,
    input  logic                   [         1:0]       role_hi,
    input  logic                   [         1:0]       role_lo,
    input  logic                   [         1:0]       role_trial,
    input  logic                                        sop,
    input  logic                                        eph,
    input  logic                                        walk_start,
    input  logic                                        resume,
    output logic                   [   BLOCK_W:0]       packet_base,
    input  hd_rate_run_e                                run,
    output logic                                        busy,
    output logic                                        nonempty,
    // fill step 1: last exact total, effective budget, largest header of
    // the last exact sweep, and the blocks of the packet in hand
    input  logic                   [        31:0]       last_total,
    input  logic                   [        31:0]       effective,
    input  logic                   [        31:0]       header_max,
    input  logic                   [   BLOCK_W:0]       records_free,
    input  logic                   [   BLOCK_W:0]       walk_blocks,
    // fill step 2: gap at its start, the cut block, the tile's last layer
    input  logic                   [        31:0]       gap,
    input  logic                                        cut_valid,
    input  logic                   [   BLOCK_W:0]       cut_ordinal,
    input  logic                                        last_layer,
    // round of fill step 1 in hand, and the rounds whose check fitted
    input  logic                   [ ROUND_W-1:0]       round,
    input  logic                   [   ROUND_W:0]       kept_rounds,
    output logic                                        round_moved,
    // block chosen by a fill sweep
    output logic                                        fill_found,
    output logic                   [   BLOCK_W:0]       fill_ordinal,
    output logic                   [ BLOCK_W-1:0]       fill_block,
    output logic                   [   LEN_W-1:0]       fill_start,
    output logic                   [   LEN_W-1:0]       fill_room,
    // rest of a pass that an earlier layer cut, before the next pass
    output logic                   [   LEN_W-1:0]       fill_rest,
    output logic                                        fill_term,
    // blocks moved by a fill step, and their records at the commit sweep
    input  logic                                        fill_mark,
    input  logic                   [ BLOCK_W-1:0]       fill_mark_block,
    input  logic                   [         3:0]       layer,
    output logic                                        record_valid,
    output logic                   [ BLOCK_W-1:0]       record_block,
    output logic                   [  PASS_W-1:0]       record_passes,
    output logic                   [   LEN_W-1:0]       record_bytes,
    // body bytes and tile-part bin of each packet, at its start
    output logic                                        packet_valid,
    output logic                                        packet_kept,
    output logic                   [  PART_W-1:0]       packet_bin,
    output logic                   [        31:0]       packet_body,
    // block records from the loader
    input  logic                                        info_valid,
    input  logic                   [ BLOCK_W-1:0]       info_k,
    input  logic                   [  PASS_W-1:0]       info_passes,
    input  logic                   [ PLANE_W-1:0]       info_zero_planes,
    input  logic                   [   CACHE_W:0]       info_base,
    // slots of every block set to the committed contributions
    input  logic                                        prepare,
    input  logic                   [   BLOCK_W:0]       blocks,
    output logic                                        prepare_busy,
    // pass cache, or pass entries from DRAM when the tile has more passes
    input  logic                                        streamed,
    output logic                                        cache_rd_en,
    output logic                   [ CACHE_W-1:0]       cache_rd_index,
    input  logic                   [         3:0][63:0] cache_rd_data,
    output logic                                        stream_req_valid,
    input  logic                                        stream_req_ready,
    output logic                   [ BLOCK_W-1:0]       stream_req_block,
    output logic                   [  PASS_W-1:0]       stream_req_first,
    output logic                   [    PASS_W:0]       stream_req_entries,
    input  logic                                        stream_idle,
    input  logic                                        stream_group_valid,
    input  logic                   [         3:0][63:0] stream_group,
    output logic                                        stream_take,
    output logic                                        stream_abort,
           hd_t2_walk_if.source                         walk,
    input  logic                   [         4:0]       walk_layer,
    input  logic                   [  PART_W-1:0]       walk_bin,
    input  logic                   [        15:0]       walk_packet,
           hd_t2_contrib_if.source                      contrib
);

  // ---------------------------------------------------------------------------
  // Block records and contribution slots
  // ---------------------------------------------------------------------------

  logic                          accept_op;
  logic                          cur_done;
  hd_coder_op_e                  cur_op;
  logic           [ BLOCK_W-1:0] cur_block;
  hd_rate_block_t                rec;
  hd_rate_slot_t                 hi_slot;
  hd_rate_slot_t                 trial_slot;
  hd_rate_block_t                rec_read;
  hd_rate_slot_t                 hi_read;
  hd_rate_slot_t                 lo_read;
  hd_rate_slot_t                 trial_read;
  logic           [FILLED_W-1:0] filled_read;
  hd_rate_slot_t                 mark_result;
  hd_rate_slot_t                 fill_result;
  logic           [FILLED_W-1:0] filled;
  logic                          bound_mark;
  logic           [ BLOCK_W-1:0] bound_mark_block;
  logic           [  PASS_W-1:0] lo_passes;
  logic                          contributes;
  // the lower slot bounds the window by its pass count only
  /* verilator lint_off UNUSEDSIGNAL */
  hd_rate_slot_t                 lo_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          take_op;

  // ---------------------------------------------------------------------------
  // Read-ahead of marking operations
  // ---------------------------------------------------------------------------

  // Marking operations of a threshold sweep are taken up to three ahead of
  // the one in hand, so that a block's slots and its first group are read
  // while the blocks before it are marked.
  localparam int unsigned AHEAD = 3;
  localparam int unsigned AHEAD_W = $clog2(AHEAD + 1);

  typedef struct packed {
    hd_coder_op_e       op;
    logic [CELL_W-1:0]  width;
    logic [CELL_W-1:0]  height;
    logic [BLOCK_W-1:0] base;
    logic [BLOCK_W-1:0] block;
    logic [CELL_W-1:0]  x;
    logic [CELL_W-1:0]  y;
    logic [4:0]         layer;
    logic [PART_W-1:0]  bin;
    logic [15:0]        packet;
    logic [BLOCK_W:0]   blocks;
  } ahead_op_t;

  typedef struct packed {
    ahead_op_t           op;
    hd_rate_block_t      rec;
    hd_rate_slot_t       hi;
    hd_rate_slot_t       lo;
    hd_rate_slot_t       trial;
    logic [FILLED_W-1:0] filled;
    logic                fetched;
  } ahead_entry_t;

  logic                                      ahead_op;
  logic                                      ahead_take;
  logic                                      direct_take;
  logic                                      pipe_empty;
  logic                                      hand_free;
  logic                                      hand_safe;
  logic           [ AHEAD_W-1:0]             in_flight;
  logic                                      read_valid;
  ahead_op_t                                 read_op;
  logic                                      fetch_valid;
  ahead_entry_t                              fetch_entry;
  logic           [   AHEAD-1:0]             queue_valid;
  ahead_entry_t   [   AHEAD-1:0]             queue_entry;
  logic           [   AHEAD-1:0][ 3:0][63:0] queue_group;
  logic                                      from_queue;
  logic                                      from_fetch;
  ahead_entry_t                              next_entry;
  logic           [         3:0][63:0]       next_group;
  logic                                      fetch_read;
  logic           [ CACHE_W-1:0]             fetch_index;
  logic                                      reader_active;
  logic                                      reader_busy;
  logic                                      held;
  logic                                      fresh;
  logic                                      ahead_sweep;
  logic                                      late_read;
  logic                                      late_pending;
  logic                                      short_window;
  logic                                      late_case;
  logic                                      late_wait;
  logic                                      fetch_want;
  logic                                      held_group;
  hd_rate_block_t                            held_rec;
  hd_rate_slot_t                             held_hi;
  hd_rate_slot_t                             held_lo;
  hd_rate_slot_t                             held_trial;
  logic           [FILLED_W-1:0]             held_filled;
  logic           [         3:0][63:0]       held_data;

  assign rec        = held ? held_rec : rec_read;
  assign hi_slot    = held ? held_hi : hi_read;
  assign lo_slot    = held ? held_lo : lo_read;
  assign trial_slot = held ? held_trial : trial_read;
  assign filled     = held ? held_filled : filled_read;

  hd_rate_slots u_slots (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .role_hi         (role_hi),
      .role_lo         (role_lo),
      .role_trial      (role_trial),
      .read            (take_op && walk.op inside {COP_LAYOUT, COP_MARK, COP_CODE}),
      .read_block      (walk.block),
      .rec             (rec_read),
      .hi_slot         (hi_read),
      .lo_slot         (lo_read),
      .trial_slot      (trial_read),
      .filled          (filled_read),
      .info_valid      (info_valid),
      .info_k          (info_k),
      .info_passes     (info_passes),
      .info_zero_planes(info_zero_planes),
      .info_base       (info_base),
      .prepare         (prepare),
      .blocks          (blocks),
      .prepare_busy    (prepare_busy),
      .mark_write      (cur_done && cur_op == COP_MARK),
      .mark_block      (cur_block),
      .mark_slot       (mark_result),
      .mark_lo_passes  (lo_passes),
      .sent_write      (cur_done && cur_op == COP_CODE && commit && contributes),
      .fill_mark       (fill_mark),
      .fill_mark_block (fill_mark_block),
      .fill_slot       (fill_result),
      .bound_mark      (bound_mark),
      .bound_mark_block(bound_mark_block),
      .bound_round     (round)
  );

  assign lo_passes = lo_slot.passes;

  // ---------------------------------------------------------------------------
  // Group reader
  // ---------------------------------------------------------------------------

  logic                     reader_start;
  logic [CACHE_W-1:0]       reader_index;
  logic [ PASS_W-1:0]       reader_first;
  logic [   PASS_W:0]       reader_entries;
  logic                     reader_stop;
  logic                     group_valid;
  logic [        3:0][63:0] group_data;
  logic                     group_take;
  logic                     reader_group_valid;
  logic [        3:0][63:0] reader_group_data;
  logic                     reader_cache_rd_en;
  logic [CACHE_W-1:0]       reader_cache_rd_index;

  hd_rate_reader u_reader (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (flush),
      .streamed          (streamed),
      .start             (reader_start),
      .index             (reader_index),
      .block             (cur_block),
      .first             (reader_first),
      .entries           (reader_entries),
      .stop              (reader_stop && !held_group),
      .group_valid       (reader_group_valid),
      .group_data        (reader_group_data),
      .group_take        (group_take && !held_group),
      .cache_rd_en       (reader_cache_rd_en),
      .cache_rd_index    (reader_cache_rd_index),
      .cache_rd_data     (cache_rd_data),
      .stream_req_valid  (stream_req_valid),
      .stream_req_ready  (stream_req_ready),
      .stream_req_block  (stream_req_block),
      .stream_req_first  (stream_req_first),
      .stream_req_entries(stream_req_entries),
      .stream_idle       (stream_idle),
      .stream_group_valid(stream_group_valid),
      .stream_group      (stream_group),
      .stream_take       (stream_take),
      .stream_abort      (stream_abort)
  );

  assign group_valid = held_group || reader_group_valid;
  assign group_data = held_group ? held_data : reader_group_data;
  assign cache_rd_en = reader_cache_rd_en || fetch_read || late_read;
  assign cache_rd_index = late_read ? reader_index : fetch_read ? fetch_index : reader_cache_rd_index;

  // ---------------------------------------------------------------------------
  // Window step
  // ---------------------------------------------------------------------------

  hd_rate_scan_e                         step_mode;
  logic          [PASS_W-1:0]            step_end;
  logic          [PASS_W-1:0]            scan_end;
  hd_rate_slot_t                         running;
  hd_rate_slot_t                         step_next;
  logic                                  step_accepted;
  hd_rate_slot_t                         step_point;
  logic                                  step_finished;
  logic          [       3:0]            step_closes;
  logic          [       3:0][LEN_W-1:0] step_length;
  logic          [       3:0][      2:0] step_log2;
  logic                                  step_open_end;
  logic          [       5:0]            step_logs;

  hd_rate_step u_step (
      .mode        (step_mode),
      .threshold   (threshold),
      .window_end  (step_end),
      .open_end    (step_open_end),
      .running     (running),
      .group       (group_data),
      .next        (step_next),
      .accepted    (step_accepted),
      .point       (step_point),
      .finished    (step_finished),
      .closes      (step_closes),
      .close_length(step_length),
      .close_log2  (step_log2),
      .logs        (step_logs)
  );

  // ---------------------------------------------------------------------------
  // Operation in hand
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    PH_START,
    PH_SCAN,
    PH_SPLIT,
    PH_MARK,
    PH_SEGMENTS,
    PH_BOUND
  } phase_e;

  logic                        cur_valid;
  phase_e                      phase;
  hd_rate_run_e                cur_run;
  logic                        quiet;
  logic                        cur_found;
  logic                        cur_fill;
  logic          [        4:0] cur_layer;
  logic          [ PART_W-1:0] cur_bin;
  logic          [       15:0] cur_packet;
  logic          [ CELL_W-1:0] cur_width;
  logic          [ CELL_W-1:0] cur_height;
  logic          [BLOCK_W-1:0] cur_base;
  logic          [ CELL_W-1:0] cur_x;
  logic          [ CELL_W-1:0] cur_y;
  logic          [  BLOCK_W:0] ordinal;
  logic                        packet_nonempty;
  logic          [       31:0] body_sum;
  hd_rate_slot_t               result;
  logic                        mark_now;
  // fill step 1
  logic          [  BLOCK_W:0] cur_np;
  logic          [        7:0] scan_logs;
  logic                        cand;
  logic          [       31:0] beta;
  logic          [       31:0] acc;
  logic          [  BLOCK_W:0] moves;
  logic          [  BLOCK_W:0] round_moves;
  logic                        pk_moved;
  logic                        bound_fits;
  logic                        accept_now;

  // Every trial walk starts a new trial in the coder, so its node changes
  // never meet those of a rejected walk.
  logic                        trial_pending;

  assign take_op = walk.valid && walk.ready;
  assign direct_take = take_op && !ahead_take;
  assign accept_op = direct_take || from_queue || from_fetch;

  // A search marks blocks without the coder.
  assign quiet = cur_run == RUN_SEARCH;
  assign busy = cur_valid || trial_pending || !pipe_empty;
  assign nonempty = packet_nonempty;
  // An operation goes ahead while fewer than AHEAD are in flight and the
  // hand is safe, and otherwise only into a free hand with nothing queued.
  // The operation in hand ends late in the clock, after its slot reads, so
  // the ready is formed for both of its outcomes and selected by it last.
  logic ahead_room;
  logic ready_ended;
  logic ready_busy;

  assign ahead_room  = ahead_sweep && walk.op inside {COP_MARK, COP_BAND} &&
                       in_flight < AHEAD_W'(AHEAD);
  assign ready_ended = pipe_empty || ahead_room;
  assign ready_busy = (!cur_valid && pipe_empty) || (ahead_room && hand_safe);
  assign walk.ready  = !prepare_busy && !trial_pending && !walk_start &&
                       (cur_done ? ready_ended : ready_busy);

  // ---------------------------------------------------------------------------
  // Contribution of the block in hand
  // ---------------------------------------------------------------------------

  logic              open_segment;
  logic [PASS_W-1:0] open_passes;
  logic [ LEN_W-1:0] open_length;
  logic              one_beat;

  // A cut pass that ends a segment stays in the open segment, because the
  // contribution stops inside it.
  assign step_open_end = phase == PH_SEGMENTS && open_segment;

  // ---------------------------------------------------------------------------
  // Segment packer
  // ---------------------------------------------------------------------------

  logic                            segments_start;
  logic                            segments_active;
  logic                            consume;
  logic                            emit;
  logic                            beat_valid;
  logic                            beat_first;
  logic                            beat_last;
  logic [    SEG_W-1:0]            beat_count;
  logic [SEGS_BEAT-1:0][LEN_W-1:0] beat_length;
  logic [SEGS_BEAT-1:0][      2:0] beat_log2;

  assign segments_start  = reader_start && cur_op == COP_CODE;
  assign segments_active = phase == PH_SEGMENTS && cur_valid;

  hd_rate_segments u_segments (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .start       (segments_start),
      .active      (segments_active),
      .advance     (segments_active && !accept_op),
      .group_valid (group_valid),
      .closes      (step_closes),
      .close_length(step_length),
      .close_log2  (step_log2),
      .finished    (step_finished),
      .open_segment(open_segment),
      .open_length (open_length),
      .open_passes (open_passes),
      .consume     (consume),
      .beat_ready  (contrib.ready),
      .beat_valid  (beat_valid),
      .beat_first  (beat_first),
      .beat_last   (beat_last),
      .beat_count  (beat_count),
      .beat_length (beat_length),
      .beat_log2   (beat_log2),
      .emit        (emit)
  );

  // ---------------------------------------------------------------------------
  // Coder side
  // ---------------------------------------------------------------------------

  hd_rate_beat u_beat (
      .trial_pending(trial_pending),
      .active       (cur_valid),
      .starting     (phase == PH_START),
      .segmenting   (phase == PH_SEGMENTS),
      .quiet        (quiet),
      .mark_now     (mark_now),
      .op           (cur_op),
      .commit       (commit),
      .sop          (sop),
      .eph          (eph),
      .nonempty     (packet_nonempty),
      .packet       (cur_packet),
      .layer        (cur_layer),
      .width        (cur_width),
      .height       (cur_height),
      .base         (cur_base),
      .x            (cur_x),
      .y            (cur_y),
      .rec          (rec),
      .trial_slot   (trial_slot),
      .mark_passes  (mark_result.passes),
      .beat_valid   (beat_valid),
      .beat_first   (beat_first),
      .beat_last    (beat_last),
      .beat_count   (beat_count),
      .beat_length  (beat_length),
      .beat_log2    (beat_log2),
      .emit         (emit),
      .done         (cur_done),
      .contributes  (contributes),
      .one_beat     (one_beat),
      .open_segment (open_segment),
      .open_length  (open_length),
      .open_passes  (open_passes),
      .contrib      (contrib)
  );

  // ---------------------------------------------------------------------------
  // Window of a marked block
  // ---------------------------------------------------------------------------

  logic                        scan_needed;
  logic                        pass_needed;
  hd_rate_scan_e               mark_mode;
  logic          [ PASS_W-1:0] mark_end;
  logic          [  LEN_W-1:0] next_length;
  logic                        next_term;
  logic          [  LEN_W-1:0] next_start;
  logic          [WIDTH_W-1:0] next_width;
  logic          [  LEN_W-1:0] next_room;
  logic                        split_take;

  hd_rate_window u_window (
      .sweep         (sweep),
      .code          (cur_op == COP_CODE),
      .fill_found    (fill_found),
      .ordinal       (ordinal),
      .fill_from     (fill_from),
      .block_passes  (rec.passes),
      .sent_passes   (rec.sent_passes),
      .base          (rec.base),
      .hi_passes     (hi_slot.passes),
      .lo_passes     (lo_passes),
      .trial_passes  (trial_slot.passes),
      .result        (result),
      .mark_mode     (mark_mode),
      .mark_end      (mark_end),
      .scan_needed   (scan_needed),
      .pass_needed   (pass_needed),
      .reader_first  (reader_first),
      .reader_entries(reader_entries),
      .reader_index  (reader_index),
      .group_data    (group_data[1:0]),
      .gap           (gap),
      .cut_valid     (cut_valid),
      .cut_ordinal   (cut_ordinal),
      .last_layer    (last_layer),
      .next_length   (next_length),
      .next_term     (next_term),
      .next_start    (next_start),
      .next_width    (next_width),
      .next_room     (next_room),
      .split_take    (split_take)
  );

  // Without a window to scan, a block is marked in the clock its slots
  // arrive, and with one in the clock of its last group, unless fill step 1
  // must first bound its move.
  logic scan_mark;

  assign scan_mark = phase == PH_SCAN && group_valid && step_finished &&
                     !(sweep == SWEEP_FILL_HULL && step_accepted);
  assign mark_now = (phase == PH_MARK) || (phase == PH_START && !scan_needed && !pass_needed) ||
                    scan_mark;
  // The block tried takes its new point in the trial run of its packet.
  assign mark_result = cur_fill ? fill_result : (phase == PH_START) ? hi_slot :
                       (sweep == SWEEP_FILL_HULL && !accept_now) ? hi_slot :
                       (phase == PH_SCAN && step_accepted) ? step_point : result;

  assign reader_start = cur_valid && phase == PH_START && !late_case &&
                        ((cur_op == COP_MARK && (scan_needed || pass_needed)) ||
                         (cur_op == COP_CODE && !one_beat && contributes));
  assign reader_stop  = (phase == PH_SCAN && group_valid && step_finished) ||
                        (phase == PH_SPLIT && group_valid) ||
                        (phase == PH_SEGMENTS && consume && step_finished);
  assign group_take = (phase inside {PH_SCAN, PH_SPLIT} && group_valid) || consume;

  assign step_mode = (phase == PH_SEGMENTS) ? SCAN_ALL : mark_mode;
  // The window end is registered as the operation starts, so the last group
  // of a scan marks the block without a path from the slot macros through
  // the window step.
  assign step_end = scan_end;

  // ---------------------------------------------------------------------------
  // Fill step 1: byte bound of a move
  // ---------------------------------------------------------------------------

  logic bound_done;

  hd_rate_bound u_bound (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .run            (cur_valid && phase == PH_BOUND),
      .rec            (rec),
      .hi_slot        (hi_slot),
      .point          (result),
      .scan_logs      (scan_logs),
      .cells_x        (cur_width),
      .cells_y        (cur_height),
      .packet_blocks  (cur_np),
      .layer          (layer),
      .packet_nonempty(packet_nonempty),
      .packet_moved   (pk_moved),
      .sop            (sop),
      .eph            (eph),
      .header_max     (header_max),
      .last_total     (last_total),
      .effective      (effective),
      .accepted       (acc),
      .moves          (moves),
      .records_free   (records_free),
      .done           (bound_done),
      .beta           (beta),
      .fits           (bound_fits)
  );

  // R plus the moves of the step, this one included, at most 4,080
  assign accept_now = sweep == SWEEP_FILL_HULL && cur_valid && cur_op == COP_MARK &&
                      phase == PH_MARK && cand && bound_fits;
  // a block keeps the first round of the layer that moved it
  assign bound_mark = cur_done && accept_now && filled == FILLED_NONE;
  assign round_moved = round_moves != '0;
  assign bound_mark_block = cur_block;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      cur_valid       <= 1'b0;
      cur_np          <= '0;
      scan_logs       <= '0;
      cand            <= 1'b0;
      acc             <= '0;
      moves           <= '0;
      round_moves     <= '0;
      pk_moved        <= 1'b0;
      cur_run         <= RUN_FULL;
      cur_found       <= 1'b0;
      cur_fill        <= 1'b0;
      fill_result     <= '0;
      trial_pending   <= 1'b0;
      held            <= 1'b0;
      held_group      <= 1'b0;
      fresh           <= 1'b0;
      phase           <= PH_START;
      cur_op          <= COP_CLEAR;
      cur_layer       <= '0;
      cur_bin         <= '0;
      cur_packet      <= '0;
      cur_width       <= '0;
      cur_height      <= '0;
      cur_base        <= '0;
      cur_block       <= '0;
      cur_x           <= '0;
      cur_y           <= '0;
      ordinal         <= '0;
      packet_base     <= '0;
      packet_nonempty <= 1'b0;
      body_sum        <= '0;
      running         <= '0;
      result          <= '0;
      scan_end        <= '0;
      fill_found      <= 1'b0;
      fill_ordinal    <= '0;
      fill_block      <= '0;
      fill_start      <= '0;
      fill_room       <= '0;
      fill_rest       <= '0;
      fill_term       <= 1'b0;
    end else begin
      if (trial_pending && contrib.ready) begin
        trial_pending <= 1'b0;
      end
      if (walk_start) begin
        trial_pending <= !commit;
        ordinal       <= resume ? packet_base : '0;
        if (!resume) begin
          packet_base <= '0;
        end
        fill_found      <= 1'b0;
        packet_nonempty <= 1'b0;
        body_sum        <= '0;
        acc             <= '0;
        round_moves     <= '0;
        pk_moved        <= 1'b0;
      end
      if (prepare) begin
        moves <= '0;
      end

      if (cur_done) begin
        cur_valid <= 1'b0;
        if (cur_op == COP_MARK) begin
          ordinal <= ordinal + 1'b1;
          if (cur_found) begin
            fill_result <= mark_result;
          end
          if (mark_result.passes != rec.sent_passes) begin
            packet_nonempty <= 1'b1;
          end
          body_sum <= body_sum + 32'(mark_result.length - rec.sent_bytes);
          if (accept_now) begin
            acc         <= acc + beta;
            moves       <= moves + 1'b1;
            round_moves <= round_moves + 1'b1;
            pk_moved    <= 1'b1;
          end
        end
        if (cur_op == COP_CLOSE) begin
          pk_moved        <= 1'b0;
          packet_nonempty <= 1'b0;
          body_sum        <= '0;
          // ordinal of the next packet's first block, for a later search
          if (quiet && !fill_found) begin
            packet_base <= ordinal;
          end
        end
      end

      // A block taken straight from the walk keeps its slots from its first
      // clock in hand, so that the blocks behind it can be read ahead.
      if (fresh) begin
        fresh <= 1'b0;
        held  <= 1'b1;
      end
      if (late_pending) begin
        held_group <= 1'b1;
      end

      if (direct_take) begin
        cur_valid  <= 1'b1;
        phase      <= PH_START;
        cur_run    <= run;
        cur_found  <= 1'b0;
        cur_fill   <= run == RUN_TRIAL && walk.block == fill_block;
        cur_op     <= walk.op;
        cur_layer  <= walk_layer;
        cur_bin    <= walk_bin;
        cur_packet <= walk_packet;
        cur_width  <= walk.width;
        cur_height <= walk.height;
        cur_base   <= walk.base;
        cur_block  <= walk.block;
        cur_np     <= walk_blocks;
        cur_x      <= walk.x;
        cur_y      <= walk.y;
        held       <= 1'b0;
        held_group <= 1'b0;
        fresh      <= ahead_sweep && walk.op == COP_MARK;
      end else if (accept_op) begin
        cur_valid  <= 1'b1;
        phase      <= PH_START;
        cur_run    <= RUN_FULL;
        cur_found  <= 1'b0;
        cur_fill   <= 1'b0;
        cur_op     <= next_entry.op.op;
        cur_layer  <= next_entry.op.layer;
        cur_bin    <= next_entry.op.bin;
        cur_packet <= next_entry.op.packet;
        cur_width  <= next_entry.op.width;
        cur_height <= next_entry.op.height;
        cur_base   <= next_entry.op.base;
        cur_block  <= next_entry.op.block;
        cur_np     <= next_entry.op.blocks;
        cur_x      <= next_entry.op.x;
        cur_y      <= next_entry.op.y;
        held       <= 1'b1;
        held_group <= next_entry.fetched;
        fresh      <= 1'b0;

        // a group read ahead is scanned in the first clock in hand
        if (next_entry.fetched) begin
          phase     <= PH_SCAN;
          running   <= next_entry.hi;
          result    <= next_entry.hi;
          scan_end  <= next_entry.lo.passes;
          scan_logs <= '0;
          cand      <= 1'b0;
        end
      end else if (cur_valid) begin
        case (phase)
          PH_START: begin
            if (cur_op == COP_MARK) begin
              running   <= hi_slot;
              result    <= hi_slot;
              scan_end  <= mark_end;
              scan_logs <= '0;
              cand      <= 1'b0;
              if (scan_needed && !late_wait) begin
                phase <= PH_SCAN;
              end else if (pass_needed) begin
                phase <= PH_SPLIT;
              end
            end else if (cur_op == COP_CODE && !one_beat && contributes) begin
              running  <= slot_empty(rec.sent_passes, rec.sent_bytes);
              scan_end <= trial_slot.passes;
              phase    <= PH_SEGMENTS;
            end
          end

          PH_SCAN: begin
            if (group_valid) begin
              held_group <= 1'b0;
              running <= step_next;
              scan_logs <= scan_logs + 8'(step_logs);
              if (step_accepted) begin
                result <= step_point;
              end
              if (step_finished) begin
                phase <= PH_MARK;
                if (sweep == SWEEP_FILL_HULL && step_accepted) begin
                  cand  <= 1'b1;
                  phase <= PH_BOUND;
                end
              end
            end
          end

          // byte bound of fill step 1's move
          PH_BOUND: begin
            if (bound_done) begin
              phase <= PH_MARK;
            end
          end

          // A whole pass may close a segment. A cut never does, because the
          // rest of the pass goes with the block's next contribution.
          PH_SPLIT: begin
            if (group_valid) begin
              phase <= PH_MARK;
            end
            if (group_valid && split_take) begin
              cur_found     <= 1'b1;
              fill_found    <= 1'b1;
              fill_ordinal  <= ordinal;
              fill_block    <= cur_block;
              fill_start    <= result.length;
              fill_room     <= next_room;
              fill_rest     <= next_start - result.length;
              fill_term     <= next_term;
              result.passes <= result.passes + 1'b1;
              if (sweep == SWEEP_FILL_CUT) begin
                result.length <= result.length + cut_count;
              end else begin
                result.length <= next_length;
                if (next_term) begin
                  result.segments  <= result.segments + 1'b1;
                  result.width     <= (next_width > result.width) ? next_width : result.width;
                  result.open_pass <= result.passes + 1'b1;
                  result.open_byte <= next_length;
                end
              end
            end
          end

          PH_SEGMENTS: begin
            if (consume) begin
              running <= step_next;
            end
          end

          default: ;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read-ahead pipeline
  // ---------------------------------------------------------------------------

  // read by the clock-cause checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic active;
  /* verilator lint_on UNUSEDSIGNAL */

  assign hand_free  = !cur_valid || cur_done;
  assign pipe_empty = !read_valid && !fetch_valid && queue_valid == '0;
  assign active     = cur_valid || !pipe_empty;

  always_comb begin
    in_flight = AHEAD_W'(read_valid) + AHEAD_W'(fetch_valid);
    for (int i = 0; i < int'(AHEAD); i++) begin
      in_flight = in_flight + AHEAD_W'(queue_valid[i]);
    end
  end

  // An operation goes ahead only behind others, so a walk without windows
  // and the band beats of a code walk keep their one clock.
  assign ahead_sweep = sweep == SWEEP_THRESHOLD && !commit && !streamed && run == RUN_FULL;
  assign ahead_op    = ahead_sweep && walk.op inside {COP_MARK, COP_BAND} &&
                       (cur_done ? !pipe_empty : !(!cur_valid && pipe_empty));
  assign ahead_take = take_op && ahead_op;

  // Slots are read ahead only while the operation in hand uses no slot read
  // data straight from the macros, because every read moves their outputs
  // on. An operation that ends in this clock is safe as well.
  assign hand_safe = !cur_valid || held || fresh || cur_op == COP_BAND;

  // The one group of a short window is read ahead while the cache port is
  // free. A short window that misses it is read in hand with one cache read,
  // not through the reader, which keeps the port free for the blocks behind
  // it. A longer window goes through the reader.
  assign short_window = hi_slot.passes < lo_passes && lo_passes - hi_slot.passes <= PASS_W'(4);
  assign late_case    = ahead_sweep && cur_valid && (held || fresh) && phase == PH_START &&
                        cur_op == COP_MARK && short_window;

  // The block read ahead takes the port before the late read of the block in
  // hand, which waits a clock. Otherwise every block behind a late read
  // would miss its own read ahead in turn.
  assign fetch_want  = read_valid && read_op.op == COP_MARK && hi_read.passes < lo_read.passes &&
                       lo_read.passes - hi_read.passes <= PASS_W'(4);
  assign late_read = late_case && !fetch_want;
  assign late_wait = late_case && fetch_want;
  assign reader_busy = reader_start || reader_active;
  assign fetch_read = fetch_want && !reader_busy;
  assign fetch_index = CACHE_W'(rec_read.base + (CACHE_W + 1)'(hi_read.passes));

  assign from_queue = hand_free && queue_valid[0];
  assign from_fetch = hand_free && !queue_valid[0] && fetch_valid;
  assign next_entry = queue_valid[0] ? queue_entry[0] : fetch_entry;
  assign next_group = queue_valid[0] ? queue_group[0] : cache_rd_data;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      read_valid    <= 1'b0;
      fetch_valid   <= 1'b0;
      late_pending  <= 1'b0;
      reader_active <= 1'b0;
    end else begin
      read_valid   <= ahead_take;
      fetch_valid  <= read_valid;
      late_pending <= late_read;
      if (reader_start) begin
        reader_active <= 1'b1;
      end else if (reader_stop) begin
        reader_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ahead_take) begin
      read_op.op     <= walk.op;
      read_op.width  <= walk.width;
      read_op.height <= walk.height;
      read_op.base   <= walk.base;
      read_op.block  <= walk.block;
      read_op.x      <= walk.x;
      read_op.y      <= walk.y;
      read_op.layer  <= walk_layer;
      read_op.bin    <= walk_bin;
      read_op.packet <= walk_packet;
      read_op.blocks <= walk_blocks;
    end
    if (read_valid) begin
      fetch_entry.op      <= read_op;
      fetch_entry.rec     <= rec_read;
      fetch_entry.hi      <= hi_read;
      fetch_entry.lo      <= lo_read;
      fetch_entry.trial   <= trial_read;
      fetch_entry.filled  <= filled_read;
      fetch_entry.fetched <= fetch_read;
    end
    if (accept_op && !direct_take) begin
      held_rec    <= next_entry.rec;
      held_hi     <= next_entry.hi;
      held_lo     <= next_entry.lo;
      held_trial  <= next_entry.trial;
      held_filled <= next_entry.filled;
      held_data   <= next_group;
    end else if (fresh) begin
      held_rec    <= rec_read;
      held_hi     <= hi_read;
      held_lo     <= lo_read;
      held_trial  <= trial_read;
      held_filled <= filled_read;
    end
    if (late_pending) begin
      held_data <= cache_rd_data;
    end
  end

  // Operations wait here while the one in hand is not done. The count taken
  // ahead leaves every operation in flight an entry.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      queue_valid <= '0;
    end else begin
      begin : shift
        logic         [AHEAD-1:0]            valid;
        ahead_entry_t [AHEAD-1:0]            entry;
        logic         [AHEAD-1:0][3:0][63:0] group;
        valid = queue_valid;
        entry = queue_entry;
        group = queue_group;
        if (from_queue) begin
          for (int i = 0; i + 1 < int'(AHEAD); i++) begin
            valid[i] = valid[i+1];
            entry[i] = entry[i+1];
            group[i] = group[i+1];
          end
          valid[AHEAD-1] = 1'b0;
        end
        if (fetch_valid && !from_fetch) begin
          for (int i = int'(AHEAD) - 1; i >= 0; i--) begin
            if (!valid[i] && (i == 0 || valid[i-1])) begin
              valid[i] = 1'b1;
              entry[i] = fetch_entry;
              group[i] = cache_rd_data;
            end
          end
        end
        queue_valid <= valid;
        queue_entry <= entry;
        queue_group <= group;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Packet totals
  // ---------------------------------------------------------------------------

  // A packet start ends on the coder's ready alone, so the packet count
  // does not wait on the slot reads that other operations end on.
  assign packet_valid = !trial_pending && cur_valid && cur_op == COP_OPEN && contrib.ready &&
                        !quiet;
  assign packet_kept = cur_run == RUN_KEPT;

  // A block moved by a fill step in this layer gives its final point to
  // hd_t2 as the commit sweep marks it.
  assign record_valid = cur_done && cur_op == COP_MARK && commit &&
                        (filled == FILLED_STEP2 ||
                         (filled[4:3] == 2'b11 && (ROUND_W + 1)'(filled[2:0]) < kept_rounds));
  assign record_block = cur_block;
  assign record_passes = mark_result.passes;
  assign record_bytes = mark_result.length;
  assign packet_bin = cur_bin;
  assign packet_body = body_sum;

endmodule
