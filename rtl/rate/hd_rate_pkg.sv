// =============================================================================
// hd_rate_pkg.sv
// Rate stage types and contribution terms
// =============================================================================

package hd_rate_pkg;

  import hd_pkg::*;

  localparam int unsigned CACHE_ENTRIES = 8192;
  localparam int unsigned CACHE_W = $clog2(CACHE_ENTRIES);
  localparam int unsigned ITERATIONS = 16;
  localparam int unsigned THRESH_W = SLOPE_W + 1;
  localparam int unsigned WIDTH_W = 5;
  localparam logic [THRESH_W-1:0] THRESH_NONE = THRESH_W'(1 << SLOPE_W);

  // Contribution of one block through a layer. Closed segments end at a pass
  // with the segment bit, the open one runs from open_pass and open_byte to
  // the contribution's end. Width is the largest length bits less
  // floor(log2 p) of the closed segments.
  typedef struct packed {
    logic [PASS_W-1:0]  passes;
    logic [LEN_W-1:0]   length;
    logic [PASS_W-1:0]  segments;
    logic [WIDTH_W-1:0] width;
    logic [PASS_W-1:0]  open_pass;
    logic [LEN_W-1:0]   open_byte;
  } hd_rate_slot_t;

  // Pass entry as stored in the pass table
  typedef struct packed {
    logic [15:0] zero;
    logic [15:0] slope;
    logic [5:0]  spare;
    logic        hull;
    logic        term;
    logic [23:0] length;
  } hd_rate_entry_t;

  // Scan of a block's window
  typedef enum logic [1:0] {
    SCAN_THRESHOLD,
    SCAN_NEXT_HULL,
    SCAN_ALL
  } hd_rate_scan_e;

  // Contributions of one sweep
  // SWEEP_FILL_HULL is fill step 1's marking sweep, coded at the step's
  // choices, so it is also the step's exact check. SWEEP_FILL_FIND searches
  // the cut block of fill step 2 and tries its whole next pass,
  // SWEEP_FILL_CUT tries the cut count, SWEEP_FILL_WHOLE searches and tries
  // the next whole-pass candidate.
  typedef enum logic [2:0] {
    SWEEP_BASE,
    SWEEP_THRESHOLD,
    SWEEP_FILL_HULL,
    SWEEP_FILL_WHOLE,
    SWEEP_FILL_CUT,
    SWEEP_ALL,
    SWEEP_FILL_FIND
  } hd_rate_sweep_e;

  // Fill marks, cleared at each layer's start: a move of fill step 2, or the
  // first round of fill step 1 that moved the block, which holds only when
  // that round's exact check fitted
  localparam int unsigned FILLED_W = 5;
  localparam int unsigned ROUND_W = 3;
  localparam logic [FILLED_W-1:0] FILLED_NONE = 5'b00000;
  localparam logic [FILLED_W-1:0] FILLED_STEP2 = 5'b10000;

  // Runs of the walk. A fill trial changes one packet, so its walk marks the
  // blocks without the coder up to the packet of the block tried, then codes
  // that packet with the kept and with the trial contribution.
  typedef enum logic [1:0] {
    RUN_FULL,
    RUN_SEARCH,
    RUN_KEPT,
    RUN_TRIAL
  } hd_rate_run_e;

  // States of the packet walk
  typedef enum logic [3:0] {
    WALK_IDLE,
    WALK_GEOM,
    WALK_CLEAR,
    WALK_LAYOUT,
    WALK_LAYOUT_WALK,
    WALK_PACKET,
    WALK_MARK_WALK,
    WALK_OPEN,
    WALK_OPENED,
    WALK_CODE_WALK,
    WALK_CLOSE,
    WALK_DRAIN,
    WALK_TRIAL
  } hd_rate_walk_state_e;

  // Length of the pass-count code of a contribution of n passes, 0 for none
  function automatic logic [4:0] pass_code_length(input logic [PASS_W-1:0] passes);
    if (passes == '0) return 5'd0;
    else if (passes == PASS_W'(1)) return 5'd1;
    else if (passes == PASS_W'(2)) return 5'd2;
    else if (passes <= PASS_W'(5)) return 5'd4;
    else if (passes <= PASS_W'(36)) return 5'd9;
    else return 5'd16;
  endfunction

  // Step of the layer sequence, for the clock count of the bound checker
  typedef enum logic [2:0] {
    STEP_IDLE,
    STEP_PREPARE,
    STEP_BASE,
    STEP_SEARCH,
    STEP_FILL1,
    STEP_FILL2,
    STEP_COMMIT
  } hd_rate_step_e;

  // Block record: placement in the pass cache and the committed contribution
  typedef struct packed {
    logic [PASS_W-1:0]  passes;
    logic [PLANE_W-1:0] zero_planes;
    logic [CACHE_W:0]   base;
    logic [PASS_W-1:0]  sent_passes;
    logic [LEN_W-1:0]   sent_bytes;
    logic [4:0]         lblock;
  } hd_rate_block_t;

  // Length bits of a segment less floor(log2 p), never below zero because
  // Lblock starts at three
  function automatic logic [WIDTH_W-1:0] segment_width(input logic [LEN_W-1:0] bytes,
                                                       input logic [PASS_W-1:0] passes);
    logic [4:0] bits;
    logic [2:0] log2;
    bits = hd_t2_pkg::bit_length(bytes);
    log2 = hd_t2_pkg::floor_log2(passes);
    return (bits > 5'(log2)) ? WIDTH_W'(bits - 5'(log2)) : '0;
  endfunction

  // Largest length bits less floor(log2 p) of the segments of a
  // contribution, the open one included. A block's byte offsets keep
  // SEG_LEN_W bits, so the open segment's length is formed in that width,
  // which keeps the slot reads that feed the header coder short.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WIDTH_W-1:0] contribution_width(input hd_rate_slot_t slot);
    logic [PASS_W-1:0]               open_passes;
    logic [hd_t2_pkg::SEG_LEN_W-1:0] open_end;
    logic [hd_t2_pkg::SEG_LEN_W-1:0] open_start;
    logic [hd_t2_pkg::SEG_LEN_W-1:0] open_bytes;
    logic [WIDTH_W-1:0]              width;
    open_passes = slot.passes - slot.open_pass;
    open_end    = slot.length[hd_t2_pkg::SEG_LEN_W-1:0];
    open_start  = slot.open_byte[hd_t2_pkg::SEG_LEN_W-1:0];
    open_bytes  = open_end - open_start;
    width       = slot.width;
    if (slot.passes != slot.open_pass &&
        segment_width(LEN_W'(open_bytes), open_passes) > width) begin
      width = segment_width(LEN_W'(open_bytes), open_passes);
    end
    return width;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Empty contribution that starts at a block's committed end
  function automatic hd_rate_slot_t slot_empty(input logic [PASS_W-1:0] passes,
                                               input logic [LEN_W-1:0] length);
    hd_rate_slot_t slot;
    slot           = '0;
    slot.passes    = passes;
    slot.length    = length;
    slot.open_pass = passes;
    slot.open_byte = length;
    return slot;
  endfunction

endpackage
