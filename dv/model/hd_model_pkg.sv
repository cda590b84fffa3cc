// =============================================================================
// hd_model_pkg.sv
// Transaction-level reference model of the encoder
// =============================================================================

package hd_model_pkg;

  import hd_pkg::*;

  // ---------------------------------------------------------------------------
  // Model types
  // ---------------------------------------------------------------------------

  typedef logic [127:0] wide_t;
  typedef byte unsigned bytes_t[$];

  typedef struct {
    longint x0;
    longint y0;
    longint x1;
    longint y1;
  } box_t;

  // One symbol of the lane stream, as hd_bpc hands it to hd_mq
  typedef struct {
    hd_sym_op_e op;
    int         cx;
    bit         d;
    bit         term;
    bit         reset;
    bit         raw_next;
  } sym_t;

  // Packet position in progression order
  typedef struct {
    int layer;
    int res;
    int comp;
    int precinct;
  } pkt_pos_t;

  // What lies at a codestream offset
  typedef enum int {
    SPAN_MARKER,
    SPAN_PACKET_HEADER,
    SPAN_BLOCK_BYTES
  } span_kind_e;

  typedef struct {
    int unsigned offset;
    int unsigned length;
    span_kind_e  kind;
    string       name;
    int          block;
    int          packet;
  } span_t;

  // Outcome of a budgeted layer against the 97% fill rule. The last two
  // are no case of the specification's fill table.
  typedef enum int {
    FILL_REACHED,
    FILL_LATER_BUDGET,
    FILL_HEADER_BITS,
    FILL_TERMINATED,
    FILL_SIXTEEN,
    FILL_CUT_REST,
    FILL_CUT_HEADER,
    FILL_CUT_COUNT,
    FILL_LAST_PASS,
    FILL_STEP_FITS
  } fill_case_e;

  // Context numbers of the symbol stream
  localparam int CX_ZC = 0;
  localparam int CX_SC = 9;
  localparam int CX_MR = 14;
  localparam int CX_RL = 17;
  localparam int CX_UNI = 18;

  // ---------------------------------------------------------------------------
  // Small arithmetic helpers
  // ---------------------------------------------------------------------------

  // Reference-grid values are 32-bit unsigned and their sums reach 2^33,
  // so every coordinate of the model is held in 64 bits.
  function automatic longint floor_div_pow2(longint value, int shift);
    return value >>> shift;
  endfunction

  function automatic longint ceil_div_pow2(longint value, int shift);
    return -((-value) >>> shift);
  endfunction

  function automatic longint unsigned ceil_div_u(longint unsigned value, longint unsigned divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  // cells(lo, hi, e) of the block numbering rule
  function automatic int cells(longint lo, longint hi, int exponent);
    if (hi <= lo) return 0;
    return int'(ceil_div_pow2(hi, exponent) - floor_div_pow2(lo, exponent));
  endfunction

  function automatic longint min_long(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  function automatic longint max_long(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic int min_int(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int max_int(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int floor_log2(longint unsigned value);
    int position;
    position = -1;
    while (value != 0) begin
      value = value >> 1;
      position++;
    end
    return position;
  endfunction

  // Round half away from zero
  function automatic int round_away(real value);
    if (value >= 0.0) return int'($floor(value + 0.5));
    return -int'($floor(-value + 0.5));
  endfunction

  // ---------------------------------------------------------------------------
  // Class files
  // ---------------------------------------------------------------------------

  `include "hd_model_tables.sv"
  `include "hd_model_mem.sv"
  `include "hd_model_mq.sv"
  `include "hd_model_block.sv"
  `include "hd_model_coder.sv"
  `include "hd_model_bitwriter.sv"
  `include "hd_model_tagtree.sv"
  `include "hd_model_job.sv"
  `include "hd_model_tile.sv"
  `include "hd_model.sv"

endpackage
