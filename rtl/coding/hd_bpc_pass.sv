// =============================================================================
// hd_bpc_pass.sv
// One coding pass engine of the bit-plane coder
// =============================================================================

module hd_bpc_pass
  import hd_pkg::*;
  import hd_bpc_pkg::*;
#(
    parameter  hd_pass_e    KIND        = PASS_SIG,
    parameter  int unsigned CB_MAX_LOG2 = 6,
    localparam int unsigned ENTRY_W     = 2 * CB_MAX_LOG2 - 2 - BANK_W
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // block configuration, stable while the block is coded
    input logic                   block_start,
    input hd_band_e               band,
    input logic     [STYLE_W-1:0] style,
    input logic     [        6:0] width,
    input logic     [        6:0] height,
    input logic     [        2:0] row_shift,
    input logic     [        7:0] stripes,
    input logic     [        7:0] groups,
    input logic     [PLANE_W-1:0] top,
    input logic     [        4:0] roi_shift,

    // plane start
    input  logic               start_valid,
    output logic               start_ready,
    input  logic [PLANE_W-1:0] start_plane,

    // progress of this pass and of the passes ahead
    output hd_bpc_progress_t progress,
    input  hd_bpc_progress_t lead_sig,
    input  hd_bpc_progress_t lead_ref,

    // stripe summary read
    output logic                      sum_req,
    output logic [               7:0] sum_stripe,
    output logic [               1:0] sum_part,
    input  logic                      sum_grant,
    input  logic [SUMMARY_WORD_W-1:0] sum_data,

    // group reads, one request per window row
    output logic           [  WIN_ROWS-1:0]                  rd_req,
    output logic           [  WIN_ROWS-1:0][READ_BANK_W-1:0] rd_bank,
    output logic           [  WIN_ROWS-1:0][    ENTRY_W-1:0] rd_entry,
    input  logic           [  WIN_ROWS-1:0]                  rd_grant,
    input  hd_bpc_sample_t [READ_BANKS-1:0][            3:0] sample_data,
    input  logic           [READ_BANKS-1:0][      ETA_W-1:0] eta_data,

    // visited-flag writes, used by the significance pass only
    output logic [ETA_WRITES-1:0]                  eta_we,
    output logic [ETA_WRITES-1:0][READ_BANK_W-1:0] eta_bank,
    output logic [ETA_WRITES-1:0][    ENTRY_W-1:0] eta_entry,
    output logic [ETA_WRITES-1:0][      ETA_W-1:0] eta_wdata,
    output logic [ETA_WRITES-1:0][      ETA_W-1:0] eta_wmask,

    // symbols
    output logic    push_valid,
    input  logic    push_ready,
    output hd_sym_t push_sym,

    // distortion of the finished pass
    output logic     dist_valid,
    input  logic     dist_ready,
    output hd_dist_t dist_data
);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_WAIT_HERE,
    ST_WAIT_BELOW,
    ST_FIND,
    ST_RUN,
    ST_TAIL,
    ST_DIST
  } state_e;

  localparam int unsigned SLOT_L = 0;
  localparam int unsigned SLOT_C = 1;
  localparam int unsigned SLOT_R = 2;

  state_e                                         state;
  logic           [ PLANE_W-1:0]                  plane;
  logic           [         7:0]                  stripe;
  logic           [         7:0]                  group;
  logic           [         1:0]                  column_in_group;
  logic           [         1:0]                  column_pick;
  logic                                           column_any;
  logic                                           column_later;
  logic                                           here_loaded;
  logic                                           group_done;
  logic                                           window_valid;
  logic           [         2:0]                  tail_step;
  logic signed    [  DIST_W-1:0]                  pass_sum;
  logic                                           sum_clear;
  logic                                           scanned;
  logic           [         7:0]                  commit_stripe;
  logic           [         7:0]                  commit_column;

  // skip vectors and search
  logic                                           fetched;
  logic                                           next_found;
  logic           [         7:0]                  next_group;
  logic                                           need_next;
  logic                                           plane_start;
  logic                                           stripe_step;
  logic                                           take_here;
  logic                                           take_below;
  logic                                           mark_new;
  logic                                           run_step;
  state_e                                         stripe_state;
  logic                                           step_on;
  logic                                           step_now;
  logic                                           window_shift;
  logic                                           right_next;
  logic                                           right_ahead;
  logic                                           look_ahead;
  logic                                           enter_far;
  logic           [         3:0]                  need_here;
  logic                                           leave_direct;
  logic                                           column_go;
  logic                                           column_new_sig;

  // window: three groups of four columns, six rows each
  hd_bpc_sample_t [WIN_COLS-1:0][   WIN_ROWS-1:0] window;
  logic           [         2:0][   WIN_ROWS-1:0] load_pending;
  logic           [         2:0][   WIN_ROWS-1:0] load_inflight;
  logic           [         2:0][            7:0] load_group;
  logic           [WIN_ROWS-1:0][READ_BANK_W-1:0] inflight_bank;

  // first group of the next stripe, loaded into the right slot
  logic           [WIN_ROWS-1:0]                  preload_pending;
  logic           [WIN_ROWS-1:0]                  preload_inflight;
  logic                                           preload_issued;
  logic                                           preload_start;
  logic                                           preload_early;
  logic                                           preload_done;
  logic                                           preload_enter;
  logic                                           preload_step;
  logic                                           need_first_next;
  logic                                           last_group;

  // ---------------------------------------------------------------------------
  // Pass attributes
  // ---------------------------------------------------------------------------

  logic                                           raw_pass;
  logic                                           raw_after;
  logic                                           term_pass;
  logic                                           first_plane;
  logic           [  PASS_W-1:0]                  pass_index;

  assign first_plane = (plane == top - 1'b1);
  assign raw_pass = pass_is_raw(KIND, style, plane, top);
  assign raw_after   = (KIND == PASS_SIG) ? raw_pass :
      (KIND == PASS_CLEAN && plane != '0) ? pass_is_raw(
      PASS_SIG, style, plane - 1'b1, top
  ) : 1'b0;
  assign term_pass = pass_ends_segment(KIND, style, plane, top);
  assign pass_index = pass_number(KIND, plane, top);

  // ---------------------------------------------------------------------------
  // Progress and gating
  // ---------------------------------------------------------------------------

  assign start_ready = (state == ST_IDLE);

  always_comb begin
    progress         = '0;
    progress.plane   = plane;
    progress.active  = (state != ST_IDLE);
    progress.scanned = scanned;
    progress.stripe  = commit_stripe;
    progress.column  = commit_column;
  end


  // word of a stripe and group in the row memories
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ENTRY_W-1:0] row_entry(input logic [7:0] at_stripe,
                                                   input logic [7:0] at_group);
    return {at_stripe[ENTRY_W/2-1:0], at_group[ENTRY_W/2-1:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // load order of the window slots: centre, left, right
  function automatic logic [1:0] slot_rank(input logic [1:0] slot);
    return (slot == 2'(SLOT_C)) ? 2'd0 : (slot == 2'(SLOT_L)) ? 2'd1 : 2'd2;
  endfunction

  // reads of a group wait until every visited flag they cover is final
  function automatic logic read_allowed(input logic [7:0] at_stripe, input logic [7:0] index);
    logic ok;
    ok = 1'b1;
    if (KIND == PASS_SIG) begin
      if (at_stripe != '0) begin
        ok = lead_past(progress, plane, at_stripe - 1'b1, group_end(index, width));
      end
    end else if (!first_plane) begin
      ok = lead_past(lead_sig, plane, at_stripe + 1'b1, group_end(index, width));
      if (KIND == PASS_CLEAN) begin
        ok = ok && lead_past(lead_ref, plane, at_stripe, group_end(index, width));
      end
    end
    return ok;
  endfunction

  // ---------------------------------------------------------------------------
  // Skip vectors
  // ---------------------------------------------------------------------------

  hd_bpc_skip #(
      .KIND       (KIND),
      .CB_MAX_LOG2(CB_MAX_LOG2)
  ) u_skip (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .plane          (plane),
      .stripes        (stripes),
      .groups         (groups),
      .group          (group),
      .window_valid   (window_valid),
      .active         ((state != ST_IDLE) && (state != ST_TAIL) && (state != ST_DIST)),
      .plane_start    (plane_start),
      .stripe_step    (stripe_step),
      .take_here      (take_here),
      .take_below     (take_below),
      .mark_new       (mark_new),
      .sum_req        (sum_req),
      .sum_stripe     (sum_stripe),
      .sum_part       (sum_part),
      .sum_grant      (sum_grant),
      .sum_data       (sum_data),
      .fetched        (fetched),
      .next_found     (next_found),
      .next_group     (next_group),
      .need_next      (need_next),
      .need_first_next(need_first_next)
  );

  assign plane_start = (state == ST_IDLE) && start_valid;
  assign stripe_step = run_step || (((state == ST_FIND) || leave_direct) && !next_found &&
      (stripe + 1'b1 < stripes));
  assign take_here = fetched && ((state == ST_WAIT_HERE) || (stripe_step && KIND != PASS_SIG));
  assign take_below = fetched && ((state == ST_WAIT_BELOW) ||
      (stripe_step && KIND == PASS_SIG && stripe + 8'd2 < stripes));
  assign mark_new = (KIND == PASS_SIG) && (state == ST_RUN) && column_go && column_new_sig;

  // ---------------------------------------------------------------------------
  // Window loads
  // ---------------------------------------------------------------------------

  logic [WIN_ROWS-1:0]      row_request;
  logic [WIN_ROWS-1:0]      rows_inside;
  logic [WIN_ROWS-1:0]      rows_inside_next;
  logic [         2:0]      slot_ok;
  logic [WIN_ROWS-1:0][1:0] row_slot;
  logic [WIN_ROWS-1:0][7:0] row_group;
  logic [         7:0]      read_group;
  logic                     preload_ok;
  logic                     preload_slot;

  // Reads not yet issued are dropped when the window is left, except those of
  // the right slot when it moves to the centre, whatever its reads have
  // reached. Its rows in flight land in the centre in the clock of the step,
  // and its reads granted in that clock or not yet issued go on as reads of
  // the centre.
  assign right_next = (load_group[SLOT_R] == group + 1'b1);

  // A group whose last column needs no right neighbour, and after which the
  // next group is not visited, reads the next visited group into the right
  // slot instead, which then moves to the centre when the group is left.
  assign look_ahead = (state == ST_RUN) && here_loaded && !need_here[3] && !need_next &&
      next_found && (next_group != group + 1'b1) && right_next && !last_group;
  assign enter_far = (next_found && leave_direct) || ((state == ST_FIND) && next_found &&
      !(window_valid && next_group == group + 1'b1 && right_next));
  assign right_ahead = window_valid && (load_group[SLOT_R] == next_group);
  assign step_now = ((state == ST_RUN) && column_go && step_on) ||
      ((state == ST_FIND) && next_found && window_valid && next_group == group + 1'b1 && right_next);
  assign window_shift = step_now || (enter_far && right_ahead);

  // Each window row is read for the first slot that waits for it, in the
  // order centre, left, right, so the slots' reads overlap in the banks.
  always_comb begin
    for (int x = 0; x < 3; x++) begin
      slot_ok[x] = read_allowed(stripe, load_group[x]);
    end
    for (int r = 0; r < WIN_ROWS; r++) begin
      row_slot[r] = 2'(SLOT_C);
      if (load_pending[SLOT_C][r] && slot_ok[SLOT_C]) begin
        row_slot[r] = 2'(SLOT_C);
      end else if (load_pending[SLOT_L][r] && slot_ok[SLOT_L]) begin
        row_slot[r] = 2'(SLOT_L);
      end else if (load_pending[SLOT_R][r] && slot_ok[SLOT_R]) begin
        row_slot[r] = 2'(SLOT_R);
      end
      row_group[r] = load_group[row_slot[r]];
    end
  end

  // A row of a later slot waits while an earlier slot reads its bank, so
  // the centre group lands first.
  logic [WIN_ROWS-1:0] row_yield;

  always_comb begin
    for (int r = 0; r < WIN_ROWS; r++) begin
      row_yield[r] = 1'b0;
      for (int q = 0; q < WIN_ROWS; q++) begin
        if (q != r && load_pending[row_slot[q]][q] && slot_ok[row_slot[q]] && slot_rank(
                row_slot[q]
            ) < slot_rank(
                row_slot[r]
            ) && rd_bank[q] == rd_bank[r]) begin
          row_yield[r] = 1'b1;
        end
      end
    end
  end

  // The preload of the next stripe's first group is gated by the rule of that
  // stripe, so at minimum lag it waits for the pass ahead and is not taken.
  assign preload_slot = (load_pending == '0) && (preload_pending != '0);
  assign preload_ok   = read_allowed(stripe + 1'b1, 8'd0);

  // The rows above and below the stripe come from the row memories, at the
  // last row of the stripe before and the first row of the stripe after.
  always_comb begin
    for (int r = 0; r < WIN_ROWS; r++) begin
      logic [9:0] row;
      logic [9:0] beat;
      logic [7:0] at_stripe;
      logic [7:0] at_group;
      at_stripe = preload_slot ? stripe + 1'b1 : stripe;
      at_group  = preload_slot ? 8'd0 : row_group[r];
      row       = {at_stripe, 2'b00} - 10'd1 + 10'(r);
      beat      = (10'(row) << row_shift) | 10'(at_group);
      if (r == 0) begin
        rd_bank[r]  = LAST_ROWS;
        rd_entry[r] = row_entry(at_stripe - 1'b1, at_group);
      end else if (r == WIN_ROWS - 1) begin
        rd_bank[r]  = FIRST_ROWS;
        rd_entry[r] = row_entry(at_stripe + 1'b1, at_group);
      end else begin
        rd_bank[r]  = READ_BANK_W'(bank_of(beat));
        rd_entry[r] = ENTRY_W'(beat >> BANK_W);
      end
      if (preload_slot) begin
        row_request[r] = preload_pending[r] && preload_ok;
      end else begin
        row_request[r] = load_pending[row_slot[r]][r] && slot_ok[row_slot[r]] && !row_yield[r];
      end
    end
  end

  // highest group read in this clock, for the lag checker
  always_comb begin
    read_group = '0;
    for (int r = 0; r < WIN_ROWS; r++) begin
      if (rd_grant[r] && row_group[r] > read_group) begin
        read_group = row_group[r];
      end
    end
  end

  assign rd_req = row_request;

  always_comb begin
    for (int r = 0; r < WIN_ROWS; r++) begin
      logic [9:0] row;
      logic [9:0] row_next;
      row                 = {stripe, 2'b00} - 10'd1 + 10'(r);
      row_next            = row + 10'd4;
      rows_inside[r]      = !row[9] && (row < 10'(height));
      rows_inside_next[r] = !row_next[9] && (row_next < 10'(height));
    end
  end

  // The right slot of the last group holds no neighbour, so it takes the
  // preload while the last columns of the stripe are coded.
  assign last_group = (group + 1'b1 >= groups);
  assign preload_start = (state == ST_RUN) && (preload_early || (window_valid && last_group &&
      (stripe + 1'b1 < stripes) && !preload_issued && (load_pending[SLOT_R] == '0) &&
      (load_inflight[SLOT_R] == '0)));
  assign preload_done = preload_issued && (preload_pending == '0) && (preload_inflight == '0);
  assign preload_enter = preload_done && need_first_next && (stripe_state == ST_FIND);
  assign preload_step = stripe_step && preload_enter;


  // ---------------------------------------------------------------------------
  // Column coding
  // ---------------------------------------------------------------------------

  hd_bpc_sample_t [WIN_ROWS-1:0]      left_col;
  hd_bpc_sample_t [WIN_ROWS-1:0]      here_col;
  hd_bpc_sample_t [WIN_ROWS-1:0]      right_col;
  hd_bpc_slot_t   [   SLOTS-1:0]      column_slots;
  logic           [         3:0]      column_eta;
  logic           [         3:0]      column_adds;
  logic           [         3:0][5:0] column_index;
  logic                               vcausal;

  assign vcausal = style[STYLE_VCAUSAL];

  always_comb begin
    for (int r = 0; r < WIN_ROWS; r++) begin
      left_col[r]  = window[3+column_pick][r];
      here_col[r]  = window[4+column_pick][r];
      right_col[r] = window[5+column_pick][r];
      if (last_group && column_pick == 2'd3) begin
        right_col[r] = '0;
      end
    end
  end

  hd_bpc_column #(
      .KIND(KIND)
  ) u_column (
      .band    (band),
      .vcausal (vcausal),
      .raw_pass(raw_pass),
      .left    (left_col),
      .here    (here_col),
      .right   (right_col),
      .slots   (column_slots),
      .visited (column_eta),
      .new_sig (column_new_sig),
      .adds    (column_adds)
  );

  // ---------------------------------------------------------------------------
  // Emission
  // ---------------------------------------------------------------------------

  logic       pending_last;
  logic       column_ready;
  logic       push_column;
  logic       tail_fire;
  logic [7:0] column_abs;
  logic       last_in_group;

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      column_index[i] = here_col[i+1].dist_index;
    end
  end

  hd_bpc_emit #(
      .KIND(KIND)
  ) u_emit (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .column_go   (column_go),
      .column_slots(column_slots),
      .column_adds (column_adds),
      .column_index(column_index),
      .column_busy (push_column),
      .column_last (pending_last),
      .tail        (state == ST_TAIL),
      .tail_step   (tail_step),
      .term_pass   (term_pass),
      .reset_pass  (style[STYLE_RESET]),
      .raw_after   (raw_after),
      .tail_fire   (tail_fire),
      .push_valid  (push_valid),
      .push_ready  (push_ready),
      .push_sym    (push_sym),
      .sum_clear   (sum_clear),
      .pass_sum    (pass_sum)
  );

  assign sum_clear = (state == ST_IDLE) && start_valid;

  // a sample with something to code for this pass, which reads few of its fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic sample_needed(input hd_bpc_sample_t sample);
    case (KIND)
      PASS_SIG: return sample.valid && !sample.sig_before;
      PASS_REF: return sample.sig_before;
      default:  return sample.valid && !sample.sig_before && !sample.eta;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // columns with something to code for this pass, in the current and next group
  function automatic logic [3:0] columns_needed(input int first);
    logic [3:0] needed;
    needed = '0;
    for (int j = 0; j < 4; j++) begin
      for (int i = 1; i < 5; i++) begin
        needed[j] |= sample_needed(window[first+j][i]);
      end
    end
    return needed;
  endfunction


  // The scan position always rests on a column to code, so the next one is
  // found beside the column logic and not in front of it.
  logic [3:0] need_ahead;
  logic [3:0] need_right;
  logic [1:0] column_next;
  logic [1:0] right_first;

  always_comb begin
    need_here    = columns_needed(4);
    need_ahead   = need_here & ~((4'b0010 << column_in_group) - 4'b0001);
    column_any   = need_here[column_in_group];
    column_pick  = column_in_group;
    column_later = need_ahead != '0;
    column_next  = first_of(need_ahead);
    right_first  = first_of(need_right);
  end

  // reads of the right slot granted in this clock, which a step hands to the centre
  logic [WIN_ROWS-1:0] right_granted;
  logic                right_complete;

  always_comb begin
    for (int r = 0; r < WIN_ROWS; r++) begin
      right_granted[r] = rd_grant[r] && !preload_slot && (row_slot[r] == 2'(SLOT_R));
    end
  end

  assign right_complete = (load_pending[SLOT_R][4:1] == '0);

  // The first column to code is taken from the stripe rows of the centre or
  // the right slot as they land, so a group entered by a load or a step loses
  // no clock to reach it.
  logic       centre_landing;
  logic [3:0] landing_need;

  always_comb begin
    landing_need = '0;
    need_right   = '0;
    for (int j = 0; j < 4; j++) begin
      for (int i = 1; i < 5; i++) begin
        landing_need[j] |= sample_needed(
            load_inflight[SLOT_C][i] ? landed(load_group[SLOT_C], i, j) : window[4+j][i]
        );
        need_right[j] |= sample_needed(
            load_inflight[SLOT_R][i] ? landed(load_group[SLOT_R], i, j) : window[8+j][i]
        );
      end
    end
  end

  assign centre_landing = (state == ST_RUN) && window_valid && (load_pending[SLOT_C] == '0) &&
      (load_inflight[SLOT_C][4:1] != '0) && (landing_need != '0);

  assign column_abs = {group[5:0], column_pick};
  assign last_in_group = !column_later;
  assign here_loaded   = window_valid && (load_pending[SLOT_C] == '0) &&
      (load_inflight[SLOT_C] == '0);
  assign group_done = (state == ST_RUN) && here_loaded && !column_any && !column_later;

  // the neighbours of this column are in the window
  always_comb begin
    column_ready = here_loaded && column_any;
    if (column_pick == 2'd0) begin
      column_ready = column_ready && (load_pending[SLOT_L] == '0) && (load_inflight[SLOT_L] == '0);
    end
    if (column_pick == 2'd3) begin
      column_ready = column_ready && (load_pending[SLOT_R] == '0) && (load_inflight[SLOT_R] == '0);
    end
  end

  assign column_go = (state == ST_RUN) && column_ready &&
      (!push_column || (pending_last && push_ready));

  // The next group is needed, so the window steps on without a search. New
  // significance of this column is left to the search, to keep the
  // significance chain off the window shift.
  assign step_on = last_in_group && (group + 1'b1 < groups) && need_next && right_next;

  // A group left for a later one that is not next to it, or for the next
  // stripe, is left without a search clock. The significance pass searches
  // after a column with new significance, which changes the groups to visit.
  assign leave_direct = (state == ST_RUN) &&
      (group_done || (column_go && last_in_group && !step_on && !run_step)) &&
      !(KIND == PASS_SIG && column_go && column_new_sig) &&
      (next_found ? (next_group != group + 1'b1) : (stripe + 1'b1 < stripes));

  // A step into the last group starts the preload in the same clock, because
  // a window takes two clocks of reads and must land before the last column.
  assign preload_early = column_go && step_on && (group + 8'd2 >= groups) &&
      (stripe + 1'b1 < stripes) && !preload_issued;

  // After the last column of the last group the next stripe is entered at
  // once, without a search clock, so narrow blocks lose less at each stripe.
  assign run_step = (state == ST_RUN) && column_go && last_in_group &&
      (group + 1'b1 >= groups) && (stripe + 1'b1 < stripes);

  always_comb begin
    if (KIND == PASS_SIG) begin
      stripe_state = (stripe + 8'd2 >= stripes || fetched) ? ST_FIND : ST_WAIT_BELOW;
    end else begin
      stripe_state = fetched ? ST_FIND : ST_WAIT_HERE;
    end
  end


  // ---------------------------------------------------------------------------
  // Visited-flag writes
  // ---------------------------------------------------------------------------

  logic [ETA_WRITES-1:0]                  eta_we_next;
  logic [ETA_WRITES-1:0][READ_BANK_W-1:0] eta_bank_next;
  logic [ETA_WRITES-1:0][    ENTRY_W-1:0] eta_entry_next;
  logic [ETA_WRITES-1:0][      ETA_W-1:0] eta_wdata_next;
  logic [ETA_WRITES-1:0][      ETA_W-1:0] eta_wmask_next;

  // The flags of a group are written once, with the last column the pass
  // codes in it, as whole words with the plane tag. A row without a visited
  // sample is not written, because its old tag reads as unvisited.
  logic [           3:0][            3:0] group_eta;

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        group_eta[i][j] = (2'(j) == column_pick) ? column_eta[i] : window[4+j][i+1].eta;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      logic [9:0] row;
      logic [9:0] beat;
      row = {stripe, 2'b00} + 10'(i);
      beat = (10'(row) << row_shift) | 10'(group);
      eta_bank_next[i] = READ_BANK_W'(bank_of(beat));
      eta_entry_next[i] = ENTRY_W'(beat >> BANK_W);
      eta_wdata_next[i] = {plane, group_eta[i]};
      eta_wmask_next[i] = '1;
      eta_we_next[i]    = (KIND == PASS_SIG) && column_go && last_in_group &&
          (group_eta[i] != '0) && (row < 10'(height));
    end

    // the last and the first row again in the row memories
    eta_bank_next[4]  = LAST_ROWS;
    eta_entry_next[4] = row_entry(stripe, group);
    eta_wdata_next[4] = eta_wdata_next[3];
    eta_wmask_next[4] = '1;
    eta_we_next[4]    = eta_we_next[3];
    eta_bank_next[5]  = FIRST_ROWS;
    eta_entry_next[5] = row_entry(stripe, group);
    eta_wdata_next[5] = eta_wdata_next[0];
    eta_wmask_next[5] = '1;
    eta_we_next[5]    = eta_we_next[0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      eta_we <= '0;
    end else begin
      eta_we <= eta_we_next;
    end
  end

  always_ff @(posedge clk) begin
    eta_bank  <= eta_bank_next;
    eta_entry <= eta_entry_next;
    eta_wdata <= eta_wdata_next;
    eta_wmask <= eta_wmask_next;
  end

  // ---------------------------------------------------------------------------
  // Distortion report
  // ---------------------------------------------------------------------------

  assign dist_valid = (state == ST_DIST);

  always_comb begin
    dist_data = '0;
    dist_data.pass = pass_index;
    dist_data.kind = KIND;
    dist_data.scale = (plane >= PLANE_W'(roi_shift)) ? (PLANE_W + 1)'(plane - PLANE_W'(roi_shift)) :
        (PLANE_W + 1)'(plane);
    dist_data.sum = pass_sum;
  end

  // A row read in the clock before, as the window holds it
  function automatic hd_bpc_sample_t landed(input logic [7:0] at_group, input int r, input int j);
    hd_bpc_sample_t             sample;
    logic           [ETA_W-1:0] flags;
    logic           [      9:0] row;
    logic                       in_block;
    flags = eta_data[inflight_bank[r]];
    row = {stripe, 2'b00} - 10'd1 + 10'(r);
    in_block = !row[9] && (row < 10'(height)) && (({at_group, 2'b00} + 10'(j)) < 10'(width));
    sample = sample_data[inflight_bank[r]][j];
    sample.valid = in_block;
    sample.sig_before = sample.sig_before && in_block;
    sample.bit_now = sample.bit_now && in_block;
    sample.refined = sample.refined && in_block;
    sample.eta        = (flags[ETA_W-1-:ETA_TAG_W] == plane) && !(KIND == PASS_SIG && r != 0) &&
        flags[j] && in_block;
    return sample;
  endfunction

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------

  logic [7:0] position_stripe;
  logic [7:0] position_column;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state            <= ST_IDLE;
      plane            <= '1;
      scanned          <= 1'b0;
      stripe           <= '0;
      group            <= '0;
      column_in_group  <= '0;
      window_valid     <= 1'b0;
      tail_step        <= '0;
      load_pending     <= '0;
      load_inflight    <= '0;
      load_group       <= '0;
      preload_pending  <= '0;
      preload_inflight <= '0;
      preload_issued   <= 1'b0;
      position_stripe  <= '0;
      position_column  <= '0;
      commit_stripe    <= '0;
      commit_column    <= '0;
    end else begin
      // the committed position trails the compute position by one clock,
      // which is when the visited-flag writes reach the memory
      commit_stripe <= position_stripe;
      commit_column <= position_column;

      if (block_start) begin
        plane <= '1;
      end

      // read grants and captures
      for (int x = 0; x < 3; x++) begin
        for (int r = 0; r < WIN_ROWS; r++) begin
          if (load_inflight[x][r]) begin
            for (int j = 0; j < 4; j++) begin
              window[4*x+j][r] <= landed(load_group[x], r, j);
            end
          end
        end
      end
      for (int r = 0; r < WIN_ROWS; r++) begin
        if (preload_inflight[r]) begin
          logic [ETA_W-1:0] flags;
          logic [      9:0] row;
          logic             row_ok;
          logic             eta_ok;
          flags  = eta_data[inflight_bank[r]];
          row    = {stripe, 2'b00} + 10'd3 + 10'(r);
          row_ok = !row[9] && (row < 10'(height));
          eta_ok = (flags[ETA_W-1-:ETA_TAG_W] == plane) && !(KIND == PASS_SIG && r != 0);
          for (int j = 0; j < 4; j++) begin
            hd_bpc_sample_t sample;
            logic           in_block;
            sample            = sample_data[inflight_bank[r]][j];
            in_block          = row_ok && (10'(j) < 10'(width));
            sample.valid      = in_block;
            sample.sig_before = sample.sig_before && in_block;
            sample.bit_now    = sample.bit_now && in_block;
            sample.refined    = sample.refined && in_block;
            sample.eta        = eta_ok && flags[j] && in_block;
            window[8+j][r] <= sample;
          end
        end
      end
      for (int r = 0; r < WIN_ROWS; r++) begin
        if (rd_grant[r]) begin
          inflight_bank[r] <= rd_bank[r];
        end
      end
      for (int r = 0; r < WIN_ROWS; r++) begin
        if (rd_grant[r] && !preload_slot) begin
          load_pending[row_slot[r]][r]  <= 1'b0;
          load_inflight[row_slot[r]][r] <= 1'b1;
        end
      end
      if (look_ahead) begin
        load_group[SLOT_R]   <= next_group;
        load_pending[SLOT_R] <= rows_inside;
      end
      preload_inflight <= rd_grant & {WIN_ROWS{preload_slot}};
      if (preload_start) begin
        preload_issued  <= 1'b1;
        preload_pending <= rows_inside_next;
      end else begin
        preload_pending <= preload_pending & ~(rd_grant &{WIN_ROWS{preload_slot}});
      end
      for (int x = 0; x < 3; x++) begin
        for (int r = 0; r < WIN_ROWS; r++) begin
          if (load_inflight[x][r] && !(rd_grant[r] && !preload_slot && row_slot[r] == 2'(x))) begin
            load_inflight[x][r] <= 1'b0;
          end
        end
      end

      // Step on by one group. The right slot moves to the centre with its
      // reads, and a left-slot read not yet landed belongs to the group left
      // behind. The significance pass writes its visited flags after this.
      if (step_now) begin
        group                 <= group + 1'b1;
        column_in_group       <= right_complete ? right_first : 2'd0;
        load_pending[SLOT_L]  <= '0;
        load_inflight[SLOT_L] <= '0;
        load_group[SLOT_C]    <= load_group[SLOT_R];
        load_pending[SLOT_C]  <= load_pending[SLOT_R] & ~right_granted;
        load_inflight[SLOT_C] <= right_granted;
        load_group[SLOT_R]    <= group + 8'd2;
        load_pending[SLOT_R]  <= (group + 8'd2 < groups) ? rows_inside : '0;
        load_inflight[SLOT_R] <= '0;
        window[3:0]           <= window[7:4];
        window[7:4]           <= window[11:8];
        window[11:8]          <= '0;
      end

      case (state)
        ST_IDLE: begin
          if (start_valid) begin
            state           <= ST_WAIT_HERE;
            plane           <= start_plane;
            scanned         <= 1'b0;
            stripe          <= '0;
            window_valid    <= 1'b0;
            position_stripe <= '0;
            position_column <= '0;
            preload_issued  <= 1'b0;
            preload_pending <= '0;
          end
        end

        ST_WAIT_HERE: begin
          if (fetched) begin
            state <= (KIND == PASS_SIG && stripe + 1'b1 < stripes) ? ST_WAIT_BELOW : ST_FIND;
          end
        end

        ST_WAIT_BELOW: begin
          if (fetched) begin
            state <= ST_FIND;
          end
        end

        ST_FIND: begin
          if (next_found) begin
            state           <= ST_RUN;
            position_stripe <= stripe;
            position_column <= {next_group[5:0], 2'b00};
            group           <= next_group;
            window_valid    <= 1'b1;
          end else if (stripe + 1'b1 < stripes) begin
            stripe          <= stripe + 1'b1;
            window_valid    <= 1'b0;
            position_stripe <= stripe + 1'b1;
            position_column <= '0;
            state           <= stripe_state;
            preload_issued  <= 1'b0;
            preload_pending <= '0;
            load_pending    <= '0;
          end else begin
            load_pending    <= '0;
            state           <= ST_TAIL;
            scanned         <= 1'b1;
            tail_step       <= (KIND == PASS_CLEAN && style[STYLE_SEGSYM]) ? 3'd0 : 3'd4;
            position_stripe <= stripes;
            position_column <= '0;
          end
        end

        ST_RUN: begin
          if (group_done) begin
            state <= ST_FIND;
          end else if (here_loaded && !column_any) begin
            column_in_group <= column_next;
          end
          if (column_go) begin
            position_column <= column_abs + 1'b1;
            if (!last_in_group) begin
              column_in_group <= column_next;
            end else if (run_step) begin
              stripe          <= stripe + 1'b1;
              window_valid    <= 1'b0;
              position_stripe <= stripe + 1'b1;
              position_column <= '0;
              state           <= stripe_state;
              preload_issued  <= 1'b0;
              preload_pending <= '0;
              load_pending    <= '0;
            end else if (!step_on) begin
              state <= ST_FIND;
            end
            if (KIND == PASS_SIG && !preload_step) begin
              for (int i = 0; i < 4; i++) begin
                window[(step_on?0 : 4)+column_pick][i+1].eta <= column_eta[i];
              end
            end
          end
        end

        ST_TAIL: begin
          if (tail_fire) begin
            if (tail_step == 3'd4) begin
              state <= ST_DIST;
            end else begin
              tail_step <= tail_step + 1'b1;
            end
          end
        end

        ST_DIST: begin
          if (dist_ready) begin
            state <= ST_IDLE;
          end
        end

        default: state <= ST_IDLE;
      endcase

      // search result taken in the clock the group is left
      if (leave_direct && !next_found) begin
        stripe          <= stripe + 1'b1;
        window_valid    <= 1'b0;
        position_stripe <= stripe + 1'b1;
        position_column <= '0;
        state           <= stripe_state;
        preload_issued  <= 1'b0;
        preload_pending <= '0;
        load_pending    <= '0;
      end

      // a later group, from the right slot when it was read ahead
      if (enter_far) begin
        state                <= ST_RUN;
        position_stripe      <= stripe;
        position_column      <= {next_group[5:0], 2'b00};
        load_group[SLOT_L]   <= next_group - 1'b1;
        load_group[SLOT_C]   <= next_group;
        load_group[SLOT_R]   <= next_group + 1'b1;
        load_pending[SLOT_L] <= (next_group != '0) ? rows_inside : '0;
        load_pending[SLOT_R] <= (next_group + 1'b1 < groups) ? rows_inside : '0;
        group                <= next_group;
        window_valid         <= 1'b1;
        if (right_ahead) begin
          column_in_group       <= right_complete ? right_first : 2'd0;
          load_pending[SLOT_C]  <= load_pending[SLOT_R] & ~right_granted;
          load_inflight[SLOT_C] <= right_granted;
          load_inflight[SLOT_R] <= '0;
          window[3:0]           <= '0;
          window[7:4]           <= window[11:8];
          window[11:8]          <= '0;
        end else begin
          column_in_group      <= '0;
          load_pending[SLOT_C] <= rows_inside;
          window               <= '0;
        end
      end

      if (centre_landing) begin
        column_in_group <= first_of(landing_need);
      end

      // right slot rows landing as the window steps on
      if (window_shift) begin
        for (int r = 0; r < WIN_ROWS; r++) begin
          if (load_inflight[SLOT_R][r]) begin
            for (int j = 0; j < 4; j++) begin
              window[4+j][r] <= landed(load_group[SLOT_R], r, j);
            end
          end
        end
      end

      // next stripe from the preloaded group, in the step clock
      if (preload_step) begin
        state                <= ST_RUN;
        group                <= '0;
        column_in_group      <= right_first;
        window_valid         <= 1'b1;
        window[3:0]          <= '0;
        window[7:4]          <= window[11:8];
        window[11:8]         <= '0;
        load_group[SLOT_C]   <= '0;
        load_group[SLOT_R]   <= 8'd1;
        load_pending[SLOT_R] <= (groups > 8'd1) ? rows_inside_next : '0;
      end

    end
  end

endmodule
