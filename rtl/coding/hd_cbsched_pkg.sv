// =============================================================================
// hd_cbsched_pkg.sv
// Scheduler tile context, band table and block states
// =============================================================================

package hd_cbsched_pkg;

  import hd_pkg::*;
  import hd_geom_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned TILE_BANDS = COMPS_MAX * BANDS_MAX;
  localparam int unsigned TBAND_W = $clog2(TILE_BANDS);
  localparam int unsigned ROB_DEPTH = INFLIGHT_MAX;
  localparam int unsigned ROB_W = $clog2(ROB_DEPTH);
  localparam int unsigned ROWS_W = TILE_W;
  localparam int unsigned LOAD_W = 15;
  localparam int unsigned FETCHES_MAX = 8;

  // ---------------------------------------------------------------------------
  // Block ownership
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    OWN_FREE  = 2'd0,
    OWN_SCHED = 2'd1,
    OWN_LANE  = 2'd2,
    OWN_ROB   = 2'd3
  } hd_owner_e;

  // ---------------------------------------------------------------------------
  // Tile context, one per work-area slot
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [2:0]         levels;
    logic [3:0]         xcb;
    logic [3:0]         ycb;
    logic [5:0][7:0]    precincts;
    logic [STYLE_W-1:0] style;
    logic               irreversible;
    logic [4:0]         roi_shift;
  } hd_ccomp_t;

  typedef struct packed {
    hd_box_t                   tile;
    hd_ccomp_t [COMPS_MAX-1:0] comp;
    hd_token_t                 tok;
    logic [ADDR_W-1:0]         coef_base;
    logic [4:0]                coef_shift;
    logic [ADDR_W-1:0]         code_base;
    logic [23:0]               code_stride;
    logic [ADDR_W-1:0]         table_base;
    logic [23:0]               table_stride;
  } hd_ctx_t;

  // per band of a tile, filled at job start
  typedef struct packed {
    logic [BLOCK_W:0]         first;
    logic [PLANE_W-1:0]       mb;
    logic signed [LOGW_W-1:0] log_weight;
  } hd_sband_t;

  // ---------------------------------------------------------------------------
  // Band numbering
  // ---------------------------------------------------------------------------

  // band number inside a component, in QCD order
  function automatic logic [3:0] qcd_index(input logic [RES_W-1:0] res, input hd_band_e band);
    if (res == '0) begin
      return 4'd0;
    end
    return 4'(3 * (32'(res) - 1) + 32'(band));
  endfunction

  // the inverse, for walks over every band of a tile
  function automatic logic [RES_W-1:0] qcd_res(input logic [3:0] index);
    case (index)
      4'd0:                return 3'd0;
      4'd1, 4'd2, 4'd3:    return 3'd1;
      4'd4, 4'd5, 4'd6:    return 3'd2;
      4'd7, 4'd8, 4'd9:    return 3'd3;
      4'd10, 4'd11, 4'd12: return 3'd4;
      default:             return 3'd5;
    endcase
  endfunction

  function automatic hd_band_e qcd_band(input logic [3:0] index);
    case (index)
      4'd0:                           return BAND_LL;
      4'd1, 4'd4, 4'd7, 4'd10, 4'd13: return BAND_HL;
      4'd2, 4'd5, 4'd8, 4'd11, 4'd14: return BAND_LH;
      default:                        return BAND_HH;
    endcase
  endfunction

endpackage
