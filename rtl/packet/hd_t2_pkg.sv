// =============================================================================
// hd_t2_pkg.sv
// Packet header coder types and code tables
// =============================================================================

package hd_t2_pkg;

  import hd_pkg::*;

  localparam int unsigned NODE_W = $clog2(NODES_MAX);
  localparam int unsigned TREE_LEVELS = 13;
  localparam int unsigned LEVEL_W = $clog2(TREE_LEVELS);
  localparam int unsigned CELL_W = 13;
  localparam int unsigned BITS_W = 32;
  localparam int unsigned BITS_COUNT_W = 6;
  localparam int unsigned PARTS_MAX = LAYERS_MAX;
  localparam int unsigned PART_W = $clog2(PARTS_MAX + 1);
  localparam int unsigned BIN_W = $clog2(PARTS_MAX);

  // Precincts and blocks are counted from the tile's first precinct, never
  // from the grid origin, so a precinct offset keeps TILE_W bits. A band's
  // first block lies at most 2^15 cells past that precinct's start.
  localparam int unsigned GRID_W = 16;
  localparam int unsigned SPAN_W = TILE_W + 15;
  localparam int unsigned PREC_W = 2 * TILE_W;

  // Code-block grid of one band, in block cells from the start of the
  // resolution's first precinct
  typedef struct packed {
    logic [GRID_W-1:0]  x0;
    logic [GRID_W-1:0]  y0;
    logic [GRID_W-1:0]  x1;
    logic [GRID_W-1:0]  y1;
    logic [3:0]         xshift;
    logic [3:0]         yshift;
    logic [BLOCK_W-1:0] kbase;
  } hd_band_grid_t;

  // Precinct grid of one resolution. Only the low bits of the first
  // precinct's column and row are kept, because only the offset of a
  // precinct from them is ever formed.
  typedef struct packed {
    logic [TILE_W-1:0] x0;
    logic [TILE_W-1:0] y0;
    logic [TILE_W-1:0] cols;
    logic [TILE_W-1:0] rows;
  } hd_res_grid_t;

  // Node word: zero bit-plane tree in the upper half, inclusion tree below
  localparam int unsigned INCL_VALUE_W = 5;
  localparam int unsigned ZBP_VALUE_W = PLANE_W;
  localparam logic [INCL_VALUE_W-1:0] INCL_NONE = '1;
  localparam logic [ZBP_VALUE_W-1:0] ZBP_NONE = '1;

  typedef struct packed {
    logic [ZBP_VALUE_W-1:0]  zbp_value;
    logic [ZBP_VALUE_W-1:0]  zbp_low;
    logic                    zbp_known;
    logic [INCL_VALUE_W-1:0] incl_value;
    logic [INCL_VALUE_W-1:0] incl_low;
    logic                    incl_known;
  } hd_node_t;

  localparam hd_node_t NODE_CLEAR = '{
      zbp_value: ZBP_NONE,
      zbp_low: '0,
      zbp_known: 1'b0,
      incl_value: INCL_NONE,
      incl_low: '0,
      incl_known: 1'b0
  };

  // ---------------------------------------------------------------------------
  // Contribution coder
  // ---------------------------------------------------------------------------

  localparam int unsigned SEGS_BEAT = 4;
  localparam int unsigned SEG_W = $clog2(SEGS_BEAT + 1);

  // A block's bytes never pass its code-byte area, at most 31,168 bytes, so
  // a segment length keeps 15 bits and Lblock, which is at most the bit
  // length of a segment, keeps 4.
  localparam int unsigned SEG_LEN_W = 15;
  localparam int unsigned LBLOCK_MAX = 15;
  localparam int unsigned LBLOCK_W = $clog2(LBLOCK_MAX + 1);
  localparam int unsigned PACK_W = 48;

  typedef enum logic [2:0] {
    COP_CLEAR,
    COP_BAND,
    COP_LAYOUT,
    COP_MARK,
    COP_CODE,
    COP_OPEN,
    COP_CLOSE,
    COP_TRIAL
  } hd_coder_op_e;

  // Level k of a precinct-band of n leaves holds at most floor(2 n / (2^k + 1))
  // nodes, the bound being met by a band of 2^(k-1) + 1 blocks in one row. A
  // precinct-band whose leaves start at B starts its level-k nodes at
  // floor(B F_k / 2^24), with F_k that ratio rounded up, so no two bands
  // overlap in any level.
  localparam int unsigned NODE_SHIFT = 24;

  function automatic longint unsigned node_factor(input int unsigned level);
    longint unsigned scale;
    scale = longint'(1) << NODE_SHIFT;
    if (level == 0) return scale;
    return (2 * scale + (longint'(1) << level)) / ((longint'(1) << level) + 1);
  endfunction

  function automatic int unsigned level_nodes(input int unsigned level);
    return int'((longint'(BLOCKS_MAX) * node_factor(level)) >> NODE_SHIFT);
  endfunction

  // Bits of a node address of level k, whose nodes all lie below
  // level_nodes(k)
  function automatic int unsigned level_addr_bits(input int unsigned level);
    return (level_nodes(level) > 1) ? $clog2(level_nodes(level)) : 1;
  endfunction

  // The coder forms floor(B F_k / 2^24) as floor(B f_k / 2^s_k) with the
  // factors below, the narrowest that give the same base for every B below
  // BLOCKS_MAX. The coder checker compares the two over every B at time 0.
  localparam int unsigned BASE_FACTOR_W = 13;

  function automatic int unsigned base_shift(input int unsigned level);
    case (level)
      0:       return 0;
      1:       return 12;
      2:       return 13;
      3:       return 14;
      4:       return 16;
      5:       return 14;
      6:       return 17;
      7:       return 19;
      8:       return 20;
      9:       return 21;
      10:      return 22;
      11:      return 23;
      12:      return 23;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned base_factor(input int unsigned level);
    case (level)
      0:       return 1;
      1:       return 2731;
      2:       return 3277;
      3:       return 3641;
      4:       return 7711;
      5:       return 993;
      6:       return 4033;
      7:       return 8129;
      8:       return 8161;
      9:       return 8177;
      10:      return 8185;
      11:      return 8189;
      12:      return 4095;
      default: return 0;
    endcase
  endfunction

  localparam int unsigned INCL_BITS_W = 32;
  localparam int unsigned ZBP_BITS_W = 64;

  // A beat inside the coder, and its state through the tree levels
  typedef struct packed {
    hd_coder_op_e                        op;
    logic                                trial;
    logic                                sop;
    logic                                eph;
    logic                                nonempty;
    // the first packet after a clear, which numbers its packets from zero
    logic                                restart;
    logic [4:0]                          layer;
    logic                                first;
    logic                                last;
    logic                                included;
    logic [PASS_W-1:0]                   new_passes;
    logic [PLANE_W-1:0]                  zero_planes;
    logic [LBLOCK_W-1:0]                 lblock;
    logic [LBLOCK_W-1:0]                 lblock_need;
    logic [SEG_W-1:0]                    seg_count;
    logic [SEGS_BEAT-1:0][SEG_LEN_W-1:0] seg_length;
    logic [SEGS_BEAT-1:0][2:0]           seg_log2;
  } hd_coder_beat_t;

  typedef struct packed {
    hd_coder_beat_t                     beat;
    logic [LEVEL_W-1:0]                 top;
    logic [TREE_LEVELS-1:0][NODE_W-1:0] addr;
    logic                               mark;
    logic                               layout;
    logic                               code_incl;
    logic                               code_zbp;
    logic [INCL_VALUE_W-1:0]            incl_low;
    logic [ZBP_VALUE_W-1:0]             zbp_low;
    logic [INCL_BITS_W-1:0]             incl_bits;
    logic [5:0]                         incl_len;
    logic [ZBP_BITS_W-1:0]              zbp_bits;
    logic [6:0]                         zbp_len;
  } hd_coder_tree_t;

  // One block's beat towards the coder
  typedef struct packed {
    hd_coder_op_e                    op;
    logic                            first;
    logic                            last;
    logic                            included;
    logic [PASS_W-1:0]               new_passes;
    logic [PLANE_W-1:0]              zero_planes;
    logic [4:0]                      lblock;
    logic [4:0]                      lblock_need;
    logic [SEG_W-1:0]                seg_count;
    logic [SEGS_BEAT-1:0][LEN_W-1:0] seg_length;
    logic [SEGS_BEAT-1:0][2:0]       seg_log2;
  } hd_contrib_t;

  // Per-block state kept by both header coders
  typedef struct packed {
    logic [PASS_W-1:0]  passes;
    logic [PLANE_W-1:0] zero_planes;
    logic [4:0]         lblock;
    logic [PASS_W-1:0]  done_passes;
    logic [PASS_W-1:0]  new_passes;
    logic [LEN_W-1:0]   done_length;
    logic [LEN_W-1:0]   new_length;
    logic               filled;
  } hd_blk_state_t;

  // One walk step of the real run between the read-ahead and the block step.
  // A band step carries width, height and leaf base in x, y and block.
  typedef struct packed {
    logic               band;
    logic               read;
    logic [BLOCK_W-1:0] block;
    logic [CELL_W-1:0]  x;
    logic [CELL_W-1:0]  y;
    hd_blk_state_t      blk;
  } hd_t2_item_t;

  // ---------------------------------------------------------------------------
  // Real run: walk steps from the precinct walk to the block step
  // ---------------------------------------------------------------------------

  // A packet is three walks over its precinct: marking, code and body. Each
  // walk but the tile's layout walks ends in a step of its own.
  typedef enum logic [2:0] {
    WK_BAND,
    WK_BLOCK,
    WK_OPEN,
    WK_CLOSE,
    WK_END
  } hd_t2_kind_e;

  typedef enum logic [1:0] {
    WM_LAYOUT,
    WM_MARK,
    WM_CODE,
    WM_BODY
  } hd_t2_wmode_e;

  // Block state of the real run, with the block's final length from its
  // summary
  typedef struct packed {
    logic [LEN_W-1:0] final_length;
    hd_blk_state_t    s;
  } hd_t2_state_t;

  // The stored lengths and Lblock keep the coder's widths. This word fills
  // a 64-bit and a 16-bit macro column.
  localparam int unsigned STATE_LEN_W = SEG_LEN_W;
  localparam int unsigned STATE_LBLOCK_W = LBLOCK_W;

  typedef struct packed {
    logic [STATE_LEN_W-1:0]    final_length;
    logic [PASS_W-1:0]         passes;
    logic [PLANE_W-1:0]        zero_planes;
    logic [STATE_LBLOCK_W-1:0] lblock;
    logic [PASS_W-1:0]         done_passes;
    logic [PASS_W-1:0]         new_passes;
    logic [STATE_LEN_W-1:0]    done_length;
    logic [STATE_LEN_W-1:0]    new_length;
    logic                      filled;
  } hd_t2_stored_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic hd_t2_stored_t state_narrow(input hd_t2_state_t state);
    hd_t2_stored_t stored;
    stored.final_length = STATE_LEN_W'(state.final_length);
    stored.passes       = state.s.passes;
    stored.zero_planes  = state.s.zero_planes;
    stored.lblock       = STATE_LBLOCK_W'(state.s.lblock);
    stored.done_passes  = state.s.done_passes;
    stored.new_passes   = state.s.new_passes;
    stored.done_length  = STATE_LEN_W'(state.s.done_length);
    stored.new_length   = STATE_LEN_W'(state.s.new_length);
    stored.filled       = state.s.filled;
    return stored;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic hd_t2_state_t state_widen(input hd_t2_stored_t stored);
    hd_t2_state_t state;
    state.final_length  = LEN_W'(stored.final_length);
    state.s.passes      = stored.passes;
    state.s.zero_planes = stored.zero_planes;
    state.s.lblock      = 5'(stored.lblock);
    state.s.done_passes = stored.done_passes;
    state.s.new_passes  = stored.new_passes;
    state.s.done_length = LEN_W'(stored.done_length);
    state.s.new_length  = LEN_W'(stored.new_length);
    state.s.filled      = stored.filled;
    return state;
  endfunction

  // One walk step. A band step carries width, height and leaf base in x, y
  // and block.
  typedef struct packed {
    hd_t2_kind_e        kind;
    hd_t2_wmode_e       walk;
    logic [3:0]         layer;
    logic [3:0]         tag;
    logic               multi;
    logic [PART_W-1:0]  bin;
    logic [BLOCK_W-1:0] block;
    logic [CELL_W-1:0]  x;
    logic [CELL_W-1:0]  y;
  } hd_t2_step_t;

  // A walk step with its block state, between the read-ahead and the block
  // step
  typedef struct packed {
    hd_t2_step_t  step;
    logic         read;
    hd_t2_state_t blk;
  } hd_t2_entry_t;

  // One precinct-band of a packet's precinct
  typedef struct packed {
    logic               valid;
    logic [CELL_W-1:0]  width;
    logic [CELL_W-1:0]  height;
    logic [BLOCK_W-1:0] base;
    logic [BLOCK_W-1:0] first;
    logic [BLOCK_W-1:0] stride;
  } hd_t2_pband_t;

  // Pass-count codeword, left to right in the low bits
  function automatic logic [BITS_W+BITS_COUNT_W-1:0] pass_code(input logic [PASS_W-1:0] passes);
    logic [      BITS_W-1:0] bits;
    logic [BITS_COUNT_W-1:0] count;
    if (passes == 8'd1) begin
      bits  = 32'b0;
      count = 6'd1;
    end else if (passes == 8'd2) begin
      bits  = 32'b10;
      count = 6'd2;
    end else if (passes <= 8'd5) begin
      bits  = {28'd0, 2'b11, 2'(passes - 8'd3)};
      count = 6'd4;
    end else if (passes <= 8'd36) begin
      bits  = {23'd0, 4'b1111, 5'(passes - 8'd6)};
      count = 6'd9;
    end else begin
      bits  = {16'd0, 9'h1ff, 7'(passes - 8'd37)};
      count = 6'd16;
    end
    return {bits, count};
  endfunction

  // Position of the leading one plus one, zero for zero
  function automatic logic [4:0] bit_length(input logic [LEN_W-1:0] value);
    logic [4:0] length;
    length = '0;
    for (int b = 0; b < int'(LEN_W); b++) begin
      if (value[b]) length = 5'(b + 1);
    end
    return length;
  endfunction

  function automatic logic [2:0] floor_log2(input logic [PASS_W-1:0] value);
    logic [2:0] position;
    position = '0;
    for (int b = 0; b < int'(PASS_W); b++) begin
      if (value[b]) position = 3'(b);
    end
    return position;
  endfunction

endpackage
