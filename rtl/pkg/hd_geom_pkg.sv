// =============================================================================
// hd_geom_pkg.sv
// Reference-grid geometry by shifts and adds
// =============================================================================

package hd_geom_pkg;

  import hd_pkg::*;

  // ---------------------------------------------------------------------------
  // Basic operations
  // ---------------------------------------------------------------------------

  // ceil(value / 2^shift)
  function automatic logic [31:0] ceil_shift(input logic [31:0] value, input logic [4:0] shift);
    logic [32:0] bias;
    bias = (33'd1 << shift) - 33'd1;
    return 32'((33'(value) + bias) >> shift);
  endfunction

  // ceil((value - offset) / 2^shift), clamped at zero. The offset is at most
  // 2^(shift-1), so the biased sum never goes negative.
  function automatic logic [31:0] ceil_shift_offset(
      input logic [31:0] value, input logic [31:0] offset, input logic [4:0] shift);
    logic [32:0] bias;
    bias = (33'd1 << shift) - 33'd1;
    return 32'((33'(value) + bias - 33'(offset)) >> shift);
  endfunction

  function automatic logic [31:0] max32(input logic [31:0] a, input logic [31:0] b);
    return (a > b) ? a : b;
  endfunction

  // ---------------------------------------------------------------------------
  // Rectangles on one grid
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [31:0] x0;
    logic [31:0] y0;
    logic [31:0] x1;
    logic [31:0] y1;
  } hd_box_t;

  function automatic logic box_empty(input hd_box_t box);
    return (box.x1 <= box.x0) || (box.y1 <= box.y0);
  endfunction

  // Resolution r of a tile-component with levels decompositions:
  // trx0 = ceil(tcx0 / 2^(levels - r)) and likewise for the other edges.
  function automatic hd_box_t res_box(input hd_box_t tile, input logic [2:0] levels,
                                      input logic [2:0] res);
    hd_box_t    box;
    logic [4:0] shift;
    shift  = 5'(levels) - 5'(res);
    box.x0 = ceil_shift(tile.x0, shift);
    box.y0 = ceil_shift(tile.y0, shift);
    box.x1 = ceil_shift(tile.x1, shift);
    box.y1 = ceil_shift(tile.y1, shift);
    return box;
  endfunction

  // Subband bounds. Band LL exists at resolution 0 only; HL, LH and HH of
  // resolution r > 0 come from decomposition level nb = levels - r + 1:
  // tbx0 = ceil((tcx0 - 2^(nb-1) * xob) / 2^nb).
  function automatic hd_box_t band_box(input hd_box_t tile, input logic [2:0] levels,
                                       input logic [2:0] res, input hd_band_e band);
    hd_box_t        box;
    logic    [ 4:0] nb;
    logic    [31:0] xoff;
    logic    [31:0] yoff;
    if (res == 3'd0) begin
      nb = 5'(levels);
    end else begin
      nb = 5'(levels) - 5'(res) + 5'd1;
    end
    xoff   = (band == BAND_HL || band == BAND_HH) ? (32'd1 << (nb - 5'd1)) : 32'd0;
    yoff   = (band == BAND_LH || band == BAND_HH) ? (32'd1 << (nb - 5'd1)) : 32'd0;
    box.x0 = ceil_shift_offset(tile.x0, xoff, nb);
    box.y0 = ceil_shift_offset(tile.y0, yoff, nb);
    box.x1 = ceil_shift_offset(tile.x1, xoff, nb);
    box.y1 = ceil_shift_offset(tile.y1, yoff, nb);
    return box;
  endfunction

  // ---------------------------------------------------------------------------
  // Precincts and code blocks
  // ---------------------------------------------------------------------------

  // Code-block exponents after precinct clipping:
  // xcb' = min(xcb, PPx - 1) for r > 0, min(xcb, PPx) for r = 0.
  function automatic logic [3:0] cblk_exp(input logic [3:0] cb, input logic [3:0] pp,
                                          input logic [2:0] res);
    logic [3:0] limit;
    limit = (res == 3'd0) ? pp : pp - 4'd1;
    return (cb < limit) ? cb : limit;
  endfunction

  // Number of grid cells of size 2^exp that a span [lo, hi) touches, with the
  // grid anchored at zero. An empty span touches none.
  function automatic logic [31:0] cells(input logic [31:0] lo, input logic [31:0] hi,
                                        input logic [3:0] exp);
    if (hi <= lo) begin
      return 32'd0;
    end
    return ceil_shift(hi, 5'(exp)) - (lo >> exp);
  endfunction

  // min(cell_start + 2^exp, limit). The last cell of the grid ends at 2^32,
  // so its end is formed in 33 bits.
  function automatic logic [31:0] cell_end(input logic [31:0] cell_start, input logic [3:0] exp,
                                           input logic [31:0] limit);
    logic [32:0] end_value;
    end_value = 33'(cell_start) + (33'd1 << exp);
    return (end_value < 33'(limit)) ? 32'(end_value) : limit;
  endfunction

endpackage
