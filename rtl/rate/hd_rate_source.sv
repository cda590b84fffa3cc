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

  localparam int unsigned PENDING = 8;

  // ---------------------------------------------------------------------------
  // Block records and contribution slots
  // ---------------------------------------------------------------------------

  logic                         accept_op;
  logic                         cur_done;
  hd_coder_op_e                 cur_op;
  logic           [BLOCK_W-1:0] cur_block;
  hd_rate_block_t               rec;
  hd_rate_slot_t                hi_slot;
  hd_rate_slot_t                trial_slot;
  hd_rate_slot_t                mark_result;
  hd_rate_slot_t                fill_result;
  logic           [FILLED_W-1:0] filled;
  logic                         bound_mark;
  logic           [BLOCK_W-1:0] bound_mark_block;
  logic           [        4:0] sent_lblock;
  logic           [ PASS_W-1:0] lo_passes;
  logic           [ PASS_W-1:0] new_passes;
  // the lower slot bounds the window by its pass count only
  /* verilator lint_off UNUSEDSIGNAL */
  hd_rate_slot_t                lo_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  hd_rate_slots u_slots (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .role_hi         (role_hi),
      .role_lo         (role_lo),
      .role_trial      (role_trial),
      .read            (accept_op),
      .read_block      (walk.block),
      .rec             (rec),
      .hi_slot         (hi_slot),
      .lo_slot         (lo_slot),
      .trial_slot      (trial_slot),
      .filled          (filled),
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
      .sent_write      (cur_done && cur_op == COP_CODE && commit && new_passes != '0),
      .sent_lblock     (sent_lblock),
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
      .stop              (reader_stop),
      .group_valid       (group_valid),
      .group_data        (group_data),
      .group_take        (group_take),
      .cache_rd_en       (cache_rd_en),
      .cache_rd_index    (cache_rd_index),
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

  // ---------------------------------------------------------------------------
  // Window step
  // ---------------------------------------------------------------------------

  hd_rate_scan_e                         step_mode;
  logic          [PASS_W-1:0]            step_end;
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
    PH_BEAT,
    PH_BOUND
  } phase_e;

  logic                        cur_valid;
  phase_e                      phase;
  hd_rate_run_e                cur_run;
  logic                        quiet;
  logic                        coder_ready;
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
  logic          [       31:0] beta_q;
  logic          [       31:0] acc;
  logic          [  BLOCK_W:0] moves;
  logic          [  BLOCK_W:0] round_moves;
  logic                        pk_moved;
  logic                        fits_bound;
  logic                        bound_fits;
  logic                        accept_now;

  // Every trial walk starts a new trial in the coder, so its node changes
  // never meet those of a rejected walk.
  logic                        trial_pending;

  assign accept_op   = walk.valid && walk.ready;

  // A search marks blocks without the coder.
  assign quiet       = cur_run == RUN_SEARCH;
  assign coder_ready = contrib.ready || quiet;
  assign busy        = cur_valid || trial_pending;
  assign nonempty    = packet_nonempty;
  assign walk.ready  = !prepare_busy && !trial_pending && !walk_start && (!cur_valid || cur_done);


  // ---------------------------------------------------------------------------
  // Contribution of the block in hand
  // ---------------------------------------------------------------------------

  logic               open_segment;
  logic [ PASS_W-1:0] open_passes;
  logic [  LEN_W-1:0] open_length;
  logic [WIDTH_W-1:0] need;
  logic [ PASS_W-1:0] segments;
  logic               one_beat;
  logic [  LEN_W-1:0] single_length;
  logic [        2:0] single_log2;

  always_comb begin
    new_passes   = trial_slot.passes - rec.sent_passes;
    open_passes  = trial_slot.passes - trial_slot.open_pass;
    open_segment = open_passes != '0;
    open_length  = trial_slot.length - trial_slot.open_byte;
    need         = trial_slot.width;
    if (open_segment && segment_width(open_length, open_passes) > need) begin
      need = segment_width(open_length, open_passes);
    end
    segments      = trial_slot.segments + PASS_W'(open_segment);

    // A single segment is either the open one or one closed at the end, and
    // runs from the committed end in both cases.
    one_beat      = segments <= PASS_W'(1);
    single_length = trial_slot.length - rec.sent_bytes;
    single_log2   = hd_t2_pkg::floor_log2(new_passes);
  end

  assign sent_lblock   = (5'(need) > rec.lblock) ? 5'(need) : rec.lblock;

  // A cut pass that ends a segment stays in the open segment, because the
  // contribution stops inside it.
  assign step_open_end = phase == PH_SEGMENTS && open_segment;

  // ---------------------------------------------------------------------------
  // Segment packer
  // ---------------------------------------------------------------------------

  logic [PENDING-1:0][LEN_W-1:0] pend_length;
  logic [PENDING-1:0][      2:0] pend_log2;
  logic [        3:0]            pend_count;
  logic                          reads_done;
  logic                          beat_sent;
  logic [        2:0]            emit_count;
  logic                          emit;
  logic                          emit_last;
  logic [        3:0]            keep_count;
  logic                          consume;

  assign emit_count = (pend_count >= 4'd4) ? 3'd4 : 3'(pend_count);
  assign emit_last = reads_done && pend_count <= 4'd4;
  assign emit       = phase == PH_SEGMENTS && cur_valid && contrib.ready &&
                      (pend_count >= 4'd4 || (reads_done && pend_count != '0));
  assign keep_count = pend_count - (emit ? 4'(emit_count) : 4'd0);
  assign consume    = phase == PH_SEGMENTS && cur_valid && !reads_done && group_valid &&
                      keep_count <= 4'd3;

  // ---------------------------------------------------------------------------
  // Coder side
  // ---------------------------------------------------------------------------

  always_comb begin
    contrib.valid       = 1'b0;
    contrib.op          = cur_op;
    contrib.trial       = !commit && cur_op != COP_LAYOUT;
    contrib.sop         = sop;
    contrib.eph         = eph;
    contrib.nonempty    = packet_nonempty;
    contrib.packet      = cur_packet;
    contrib.layer       = cur_layer;
    contrib.width       = cur_width;
    contrib.height      = cur_height;
    contrib.base        = cur_base;
    contrib.x           = cur_x;
    contrib.y           = cur_y;
    contrib.first       = 1'b1;
    contrib.last        = 1'b1;
    contrib.included    = rec.sent_passes != '0;
    contrib.new_passes  = new_passes;
    contrib.zero_planes = rec.zero_planes;
    contrib.lblock      = rec.lblock;
    contrib.lblock_need = 5'(need);
    contrib.seg_count   = '0;
    contrib.seg_length  = '0;
    contrib.seg_log2    = '0;
    cur_done            = 1'b0;

    if (trial_pending) begin
      contrib.op    = COP_TRIAL;
      contrib.valid = 1'b1;
    end else if (cur_valid) begin
      case (cur_op)
        COP_MARK: begin
          contrib.first = (rec.sent_passes == '0) && (mark_result.passes != rec.sent_passes);
          contrib.valid = mark_now;
          cur_done      = mark_now && coder_ready;
        end

        COP_LAYOUT: begin
          contrib.valid = 1'b1;
          cur_done      = coder_ready;
        end

        COP_CODE: begin
          if (phase == PH_START) begin
            contrib.valid = one_beat || new_passes == '0;
            if (new_passes != '0) begin
              contrib.seg_count     = SEG_W'(1);
              contrib.seg_length[0] = single_length;
              contrib.seg_log2[0]   = single_log2;
            end
            cur_done = contrib.valid && contrib.ready;
          end else if (phase == PH_SEGMENTS) begin
            contrib.valid     = pend_count >= 4'd4 || (reads_done && pend_count != '0);
            contrib.first     = !beat_sent;
            contrib.last      = emit_last;
            contrib.seg_count = SEG_W'(emit_count);
            for (int i = 0; i < int'(SEGS_BEAT); i++) begin
              contrib.seg_length[i] = (i < int'(emit_count)) ? pend_length[i] : '0;
              contrib.seg_log2[i]   = (i < int'(emit_count)) ? pend_log2[i] : '0;
            end
            cur_done = emit && emit_last;
          end
        end

        default: begin
          contrib.valid = 1'b1;
          cur_done      = coder_ready;
        end
      endcase
      if (quiet) begin
        contrib.valid = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window of a marked block
  // ---------------------------------------------------------------------------

  // The fill sweeps look for their block from the ordinal given, so a block
  // without a candidate costs no sweep of its own.
  logic                       scan_needed;
  logic                       fill_turn;
  hd_rate_scan_e              mark_mode;
  logic          [PASS_W-1:0] mark_end;

  logic                       pass_needed;

  always_comb begin
    fill_turn   = !fill_found && (ordinal >= fill_from);
    mark_mode   = SCAN_THRESHOLD;
    mark_end    = lo_passes;
    scan_needed = 1'b0;
    case (sweep)
      SWEEP_THRESHOLD: begin
        scan_needed = hi_slot.passes < lo_passes;
      end
      SWEEP_FILL_HULL: begin
        mark_mode   = SCAN_NEXT_HULL;
        mark_end    = rec.passes;
        scan_needed = hi_slot.passes < rec.passes;
      end
      SWEEP_ALL: begin
        mark_mode   = SCAN_ALL;
        mark_end    = rec.passes;
        scan_needed = hi_slot.passes < rec.passes;
      end
      default: ;
    endcase
    pass_needed = (sweep inside {SWEEP_FILL_FIND, SWEEP_FILL_WHOLE, SWEEP_FILL_CUT}) && fill_turn &&
                  hi_slot.passes < rec.passes;
  end

  // Without a window to scan, a block is marked in the clock its slots arrive.
  assign mark_now = (phase == PH_MARK) || (phase == PH_START && !scan_needed && !pass_needed);
  // The block tried takes its new point in the trial run of its packet.
  assign mark_result = cur_fill ? fill_result : (phase == PH_START) ? hi_slot :
                       (sweep == SWEEP_FILL_HULL && !accept_now) ? hi_slot : result;

  assign reader_start = cur_valid && phase == PH_START &&
                        ((cur_op == COP_MARK && (scan_needed || pass_needed)) ||
                         (cur_op == COP_CODE && !one_beat && new_passes != '0));
  // A whole or cut pass is read with the pass before it, whose end is the
  // cut's start.
  always_comb begin
    if (cur_op == COP_CODE) begin
      reader_first   = rec.sent_passes;
      reader_entries = (PASS_W + 1)'(trial_slot.passes - rec.sent_passes);
    end else if (pass_needed) begin
      reader_first   = hi_slot.passes - PASS_W'(hi_slot.passes != '0);
      reader_entries = (PASS_W + 1)'(1) + (PASS_W + 1)'(hi_slot.passes != '0);
    end else begin
      reader_first   = hi_slot.passes;
      reader_entries = (PASS_W + 1)'(mark_end - hi_slot.passes);
    end
    reader_index = CACHE_W'(rec.base + (CACHE_W + 1)'(reader_first));
  end
  assign reader_stop  = (phase == PH_SCAN && group_valid && step_finished) ||
                        (phase == PH_SPLIT && group_valid) ||
                        (phase == PH_SEGMENTS && consume && step_finished);
  assign group_take = (phase inside {PH_SCAN, PH_SPLIT} && group_valid) || consume;

  assign step_mode = (phase == PH_SEGMENTS) ? SCAN_ALL : mark_mode;
  assign step_end = (phase == PH_SEGMENTS) ? trial_slot.passes : mark_end;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  // lengths and segment bits of the two entries around a whole or cut pass
  /* verilator lint_off UNUSEDSIGNAL */
  hd_rate_entry_t               next_entry;
  logic           [  LEN_W-1:0] next_start;
  logic           [ PASS_W-1:0] next_open;
  logic           [WIDTH_W-1:0] next_width;

  hd_rate_entry_t               before_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign before_entry = hd_rate_entry_t'(group_data[0]);
  assign next_entry = hd_rate_entry_t'((result.passes != '0) ? group_data[1] : group_data[0]);
  assign next_start = (result.passes != '0) ? before_entry.length : '0;
  assign next_open = result.passes + 1'b1 - result.open_pass;
  assign next_width = segment_width(next_entry.length - result.open_byte, next_open);

  // ---------------------------------------------------------------------------
  // Fill step 2: the next pass from the block's end byte
  // ---------------------------------------------------------------------------

  logic [LEN_W-1:0] next_room;
  logic             split_take;

  assign next_room = next_entry.length - result.length;

  // The cut block's next pass can be cut and covers the gap; a whole-pass
  // candidate's next pass is no longer than the gap and is not the cut
  // block's; the cut count goes to the block named.
  always_comb begin
    case (sweep)
      SWEEP_FILL_FIND:  split_take = (!next_entry.term || last_layer) && 32'(next_room) >= gap;
      // a next pass longer than the gap left is cut where it can be
      SWEEP_FILL_WHOLE: split_take = (32'(next_room) <= gap || !next_entry.term || last_layer) &&
                                     !(cut_valid && ordinal == cut_ordinal);
      default:          split_take = 1'b1;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Fill step 1: byte bound of a move (encoder specification, 10.4.1)
  // ---------------------------------------------------------------------------

  function automatic logic [LEVEL_W-1:0] cells_levels(input logic [CELL_W-1:0] cells);
    logic [LEVEL_W-1:0] level;
    level = '0;
    for (int k = 0; k < int'(TREE_LEVELS); k++) begin
      if ((CELL_W + 1)'(cells) > ((CELL_W + 1)'(1) << k)) level = LEVEL_W'(k + 1);
    end
    return level;
  endfunction

  // The bound takes five registered steps while the candidate waits in
  // PH_BOUND. Every input of the first step (slots, result, acc and the
  // sweep's totals) holds through them, so each step may also read the
  // registers of any earlier one.
  localparam int unsigned BOUND_STEPS = 5;

  logic [$clog2(BOUND_STEPS)-1:0] bound_step;
  logic                           bound_run;

  assign bound_run = cur_valid && phase == PH_BOUND;

  // step 1: raw terms of both points, packet terms and the room left
  logic        [ PASS_W-1:0] p_open_n;
  logic        [ PASS_W-1:0] q_open_n;
  logic        [  LEN_W-1:0] p_open_len;
  logic        [  LEN_W-1:0] q_open_len;
  logic        [WIDTH_W-1:0] p_width_in;
  logic        [WIDTH_W-1:0] q_width_in;
  logic        [ PASS_W-1:0] p_count;
  logic        [ PASS_W-1:0] q_count;
  logic        [   PASS_W:0] p_segs;
  logic        [   PASS_W:0] q_segs;
  logic        [        4:0] bound_lblock;
  logic        [       31:0] body_growth;
  logic        [       31:0] packet_bits;
  logic        [       31:0] header_bytes;
  logic signed [       33:0] room;
  logic                      records_room;

  // step 2: Lblock increase, floor(log2 p) of the open segment and pass code
  logic        [        4:0] p_raise;
  logic        [        4:0] q_raise;
  logic        [        2:0] p_log2;
  logic        [        2:0] q_log2;
  logic                      p_empty;
  logic        [        4:0] p_code;
  logic        [        4:0] q_code;
  logic        [       31:0] fixed_bytes;

  // step 3: segment products and the small terms
  logic        [       31:0] p_product;
  logic        [       31:0] q_product;
  logic        [       31:0] small_bits;
  logic        [       31:0] extra_bits;

  // step 4: header bits, step 5: bytes and the decision
  logic signed [       31:0] bits_bound;
  logic signed [       31:0] stuffed;
  logic        [       31:0] tree_levels;
  logic        [       31:0] header_room;
  logic                      first_inclusion;
  logic                      packet_closed;

  function automatic logic [WIDTH_W-1:0] open_width(input logic [WIDTH_W-1:0] width,
                                                    input logic [LEN_W-1:0] length,
                                                    input logic [PASS_W-1:0] passes);
    if (passes != '0 && segment_width(length, passes) > width) return segment_width(length, passes);
    return width;
  endfunction

  always_comb begin
    tree_levels = 32'((cells_levels(cur_width) > cells_levels(cur_height)) ?
                      cells_levels(cur_width) : cells_levels(cur_height)) + 32'd1;
    first_inclusion = rec.sent_passes == '0 && hi_slot.passes == '0;
    packet_closed = !packet_nonempty && hi_slot.passes == rec.sent_passes;
    header_room = header_max - (sop ? 32'd6 : 32'd0) - (eph ? 32'd2 : 32'd0);
    stuffed = (bits_bound * 9 + 63) >>> 6;
    beta = 32'(fixed_bytes) + 32'(stuffed);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      bound_step <= '0;
    end else if (bound_run) begin
      bound_step <= bound_step + 1'b1;
    end else begin
      bound_step <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (bound_run) begin
      p_open_n     <= hi_slot.passes - hi_slot.open_pass;
      q_open_n     <= result.passes - result.open_pass;
      p_open_len   <= hi_slot.length - hi_slot.open_byte;
      q_open_len   <= result.length - result.open_byte;
      p_width_in   <= hi_slot.width;
      q_width_in   <= result.width;
      p_count      <= hi_slot.passes - rec.sent_passes;
      q_count      <= result.passes - rec.sent_passes;
      p_segs       <= (PASS_W + 1)'(hi_slot.segments) +
                      (PASS_W + 1)'(hi_slot.passes != hi_slot.open_pass);
      q_segs       <= (PASS_W + 1)'(result.segments) +
                      (PASS_W + 1)'(result.passes != result.open_pass);
      bound_lblock <= rec.lblock;
      body_growth  <= 32'(result.length - hi_slot.length);
      packet_bits  <= (first_inclusion ?
                       32'd4 * (tree_levels - 32'd1) + 32'(rec.zero_planes) + tree_levels : 32'd0) +
                      (packet_closed ? 32'd1 + 32'(cur_np) * (32'(layer) + 32'd1) : 32'd0);
      header_bytes <= pk_moved ? 32'd0 : ((header_room + 32'd7) >> 3) + 32'd1;
      room         <= 34'(effective) - 34'(last_total) - 34'(acc);
      records_room <= 32'(moves) + 32'd17 <= 32'(records_free);

      p_raise     <= (5'(open_width(p_width_in, p_open_len, p_open_n)) > bound_lblock) ?
                     5'(open_width(p_width_in, p_open_len, p_open_n)) - bound_lblock : '0;
      q_raise     <= (5'(open_width(q_width_in, q_open_len, q_open_n)) > bound_lblock) ?
                     5'(open_width(q_width_in, q_open_len, q_open_n)) - bound_lblock : '0;
      p_log2      <= (p_open_n != '0) ? hd_t2_pkg::floor_log2(p_open_n) : '0;
      q_log2      <= (q_open_n != '0) ? hd_t2_pkg::floor_log2(q_open_n) : '0;
      p_empty     <= p_count == '0;
      p_code      <= pass_code_length(p_count);
      q_code      <= pass_code_length(q_count);
      fixed_bytes <= body_growth + header_bytes;

      p_product  <= 32'(p_segs) * (32'(bound_lblock) + 32'(p_raise));
      q_product  <= 32'(q_segs) * (32'(bound_lblock) + 32'(q_raise));
      small_bits <= 32'(q_code) - 32'(p_code) + 32'(p_empty) + 32'(q_raise) - 32'(p_raise) +
                    32'(scan_logs) + 32'(q_log2) - 32'(p_log2);
      extra_bits <= packet_bits;

      bits_bound <= small_bits + q_product - p_product + extra_bits;

      beta_q      <= beta;
      bound_fits  <= $signed({2'b00, beta}) <= room && records_room;
    end
  end

  // R plus the moves of the step, this one included, at most 4,080
  assign fits_bound = bound_fits;
  assign accept_now = sweep == SWEEP_FILL_HULL && cur_valid && cur_op == COP_MARK &&
                      phase == PH_MARK && cand && fits_bound;
  // a block keeps the first round of the layer that moved it
  assign bound_mark = cur_done && accept_now && filled == FILLED_NONE;
  assign round_moved = round_moves != '0;
  assign bound_mark_block = cur_block;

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
      fill_found      <= 1'b0;
      fill_ordinal    <= '0;
      fill_block      <= '0;
      fill_start      <= '0;
      fill_room       <= '0;
      fill_rest       <= '0;
      fill_term       <= 1'b0;
      pend_length     <= '0;
      pend_log2       <= '0;
      pend_count      <= '0;
      reads_done      <= 1'b0;
      beat_sent       <= 1'b0;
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
            acc         <= acc + beta_q;
            moves       <= moves + 1'b1;
            round_moves <= round_moves + 1'b1;
            pk_moved <= 1'b1;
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

      if (accept_op) begin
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
      end else if (cur_valid) begin
        case (phase)
          PH_START: begin
            if (cur_op == COP_MARK) begin
              running   <= hi_slot;
              result    <= hi_slot;
              scan_logs <= '0;
              cand      <= 1'b0;
              if (scan_needed) begin
                phase <= PH_SCAN;
              end else if (pass_needed) begin
                phase <= PH_SPLIT;
              end
            end else if (cur_op == COP_CODE && !one_beat && new_passes != '0) begin
              running    <= slot_empty(rec.sent_passes, rec.sent_bytes);
              pend_count <= '0;
              reads_done <= 1'b0;
              beat_sent  <= 1'b0;
              phase      <= PH_SEGMENTS;
            end
          end

          PH_SCAN: begin
            if (group_valid) begin
              running   <= step_next;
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
            if (bound_step == ($clog2(BOUND_STEPS))'(BOUND_STEPS - 1)) begin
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
              fill_term     <= next_entry.term;
              result.passes <= result.passes + 1'b1;
              if (sweep == SWEEP_FILL_CUT) begin
                result.length <= result.length + cut_count;
              end else begin
                result.length <= next_entry.length;
                if (next_entry.term) begin
                  result.segments  <= result.segments + 1'b1;
                  result.width     <= (next_width > result.width) ? next_width : result.width;
                  result.open_pass <= result.passes + 1'b1;
                  result.open_byte <= next_entry.length;
                end
              end
            end
          end

          PH_SEGMENTS: begin
            if (consume) begin
              running <= step_next;
              if (step_finished) begin
                reads_done <= 1'b1;
              end
            end
            if (emit) begin
              beat_sent <= 1'b1;
            end
            pend_count <= keep_count + (consume ? 4'(step_closes[0]) + 4'(step_closes[1]) +
                                                  4'(step_closes[2]) + 4'(step_closes[3]) +
                                                  4'(step_finished && open_segment) : 4'd0);
          end

          default: ;
        endcase
      end

      // Closings join the queue behind the segments kept after this clock's
      // beat, and the open segment follows the last group.
      if (phase == PH_SEGMENTS && cur_valid) begin
        begin : pack
          logic [PENDING-1:0][LEN_W-1:0] shifted_length;
          logic [PENDING-1:0][      2:0] shifted_log2;
          logic [        3:0]            fill;
          shifted_length = pend_length;
          shifted_log2   = pend_log2;
          if (emit) begin
            for (int i = 0; i < int'(PENDING); i++) begin
              shifted_length[i] = (i + int'(emit_count) < int'(PENDING)) ?
                                  pend_length[i+int'(emit_count)] : '0;
              shifted_log2[i]   = (i + int'(emit_count) < int'(PENDING)) ?
                                  pend_log2[i+int'(emit_count)] : '0;
            end
          end
          fill = keep_count;
          if (consume) begin
            for (int j = 0; j < 4; j++) begin
              if (step_closes[j]) begin
                shifted_length[fill[2:0]] = step_length[j];
                shifted_log2[fill[2:0]]   = step_log2[j];
                fill                      = fill + 1'b1;
              end
            end
            if (step_finished && open_segment) begin
              shifted_length[fill[2:0]] = open_length;
              shifted_log2[fill[2:0]]   = hd_t2_pkg::floor_log2(open_passes);
            end
          end
          pend_length <= shifted_length;
          pend_log2   <= shifted_log2;
        end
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
