// =============================================================================
// hd_quant_pkg.sv
// Quantizer band table and segment types
// =============================================================================

package hd_quant_pkg;

  import hd_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned QBANDS = BANDS_MAX;
  localparam int unsigned QBAND_W = $clog2(QBANDS);
  localparam int unsigned SEG_BEATS = 16;
  localparam int unsigned BEAT_ADDR_W = ADDR_W - 4;
  localparam int unsigned WRITES_MAX = 16;
  // r = floor(2^RECIP_NUMERATOR / (2048 + mu)) needs RECIP_NUMERATOR - 10 bits
  localparam int unsigned RECIP_NUMERATOR = 36;
  localparam int unsigned RECIP_W = RECIP_NUMERATOR - 10;
  localparam int unsigned PRODUCT_W = DWT_W + RECIP_W;

  // m = (|y| * r) >> (QUANT_SHIFT_BASE + B - eps): the reciprocal's numerator
  // less the mantissa's 2^11, and the word's fraction bits
  localparam int unsigned QUANT_SHIFT_BASE = RECIP_NUMERATOR - 11 + DWT_FRAC;

  // ---------------------------------------------------------------------------
  // One band of the component being quantized
  // ---------------------------------------------------------------------------

  // ROI rectangle mapped to one band, band-local and half-open
  typedef struct packed {
    logic              enable;
    logic [TILE_W-1:0] x0;
    logic [TILE_W-1:0] x1;
    logic [TILE_W-1:0] y0;
    logic [TILE_W-1:0] y1;
  } hd_qrect_t;

  typedef struct packed {
    logic               present;
    logic [2:0]         xcb;
    logic [2:0]         ycb;
    logic [5:0]         x_phase;
    logic [5:0]         y_phase;
    logic [TILE_W-1:0]  width;
    logic [TILE_W-1:0]  height;
    logic [TILE_W-1:0]  across;
    logic [BLOCK_W:0]   first;
    logic [PLANE_W-1:0] mb;
    logic [RECIP_W-1:0] recip;
    logic [5:0]         shift;
  } hd_qband_t;

  // ---------------------------------------------------------------------------
  // Block-row readiness carried by the last burst of a block row
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic              valid;
    logic              tile;
    logic [SLOT_W-1:0] slot;
    logic [3:0]        seq;
    logic [COMP_W-1:0] comp;
    logic [RES_W-1:0]  res;
    hd_band_e          band;
    logic [9:0]        block_row;
    logic              tile_end;
  } hd_qreport_t;

  // ---------------------------------------------------------------------------
  // A finished row segment in the staging buffer
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [4:0]             buffer;
    logic [BEAT_ADDR_W-1:0] beat_addr;
    logic [4:0]             beats;
    logic [3:0]             first_words;
    logic [3:0]             last_words;
    hd_qreport_t            report;
  } hd_qseg_t;

  // ---------------------------------------------------------------------------
  // Quantizer pipeline
  // ---------------------------------------------------------------------------

  // a coefficient beat as it arrives
  typedef struct packed {
    logic [1:0][DWT_W-1:0] data;
    logic                  pair;
    logic [COMP_W-1:0]     comp;
    logic [RES_W-1:0]      res;
    hd_band_e              band;
    logic [TILE_W-1:0]     row;
    logic [TILE_W-1:0]     col;
    logic                  row_end;
    logic                  comp_end;
  } coef_beat_t;

  // one or two words of one band row that fall in one row segment
  typedef struct packed {
    logic                  valid;
    logic                  bank;
    logic                  tile;
    logic                  last;
    logic [QBAND_W-1:0]    index;
    logic [COMP_W-1:0]     comp;
    logic [RES_W-1:0]      res;
    hd_band_e              band;
    logic [TILE_W-1:0]     row;
    logic [TILE_W-1:0]     col;
    logic                  two;
    logic [1:0][DWT_W-1:0] data;
    logic                  row_end;
    logic                  comp_end;
    hd_qband_t             geom;
  } quant_op_t;

  // the same words, located and on their way to quantization
  typedef struct packed {
    logic               valid;
    logic               tile;
    logic [QBAND_W-1:0] index;
    logic               two;
    logic [1:0]         sign;
    logic [1:0]         roi;
    logic [PLANE_W-1:0] mb;
    logic [5:0]         shift;
    logic               seg_start;
    logic               seg_end;
    logic [5:0]         first_x;
    logic [5:0]         last_x;
    logic [1:0]         row_offset;
    hd_qreport_t        report;
  } place_op_t;

  // what the stream needs of a tile after its bands are set up
  typedef struct packed {
    hd_token_t         tok;
    logic [ADDR_W-1:0] coef_base;
    logic [4:0]        coef_shift;
  } tile_rec_t;

endpackage
