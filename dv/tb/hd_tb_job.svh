// =============================================================================
// hd_tb_job.svh
// Tile job as software would describe it
// =============================================================================

// -----------------------------------------------------------------------------
// Field indices shared with hd_tb_dpi.c
// -----------------------------------------------------------------------------

localparam int FIELD_GEOMETRY = 0;  // Xsiz .. YTOsiz, eight fields
localparam int FIELD_TILE_COL = 8;
localparam int FIELD_TILE_ROW = 9;
localparam int FIELD_TILES_X = 10;
localparam int FIELD_TILES_Y = 11;
localparam int FIELD_NCOMP = 12;
localparam int FIELD_MCT = 13;
localparam int FIELD_PROG = 14;
localparam int FIELD_LAYERS = 15;
localparam int FIELD_SOP = 16;
localparam int FIELD_EPH = 17;
localparam int FIELD_FIRST = 18;
localparam int FIELD_LAST = 19;
localparam int FIELD_TP_SPLIT = 20;
localparam int FIELD_OUT_ADDR = 21;
localparam int FIELD_OUT_CAP = 22;
localparam int FIELD_ROI_ENABLE = 23;
localparam int FIELD_ROI_RECT = 24;  // x0, y0, x1, y1 per rectangle
localparam int FIELD_BUDGET = 40;
localparam int FIELD_COMP = 64;
localparam int FIELD_COMP_STRIDE = 40;
localparam int FIELDS = FIELD_COMP + 4 * FIELD_COMP_STRIDE;

// offsets inside one component
localparam int CF_PRECISION = 0;
localparam int CF_SIGNED = 1;
localparam int CF_IRREV = 2;
localparam int CF_LEVELS = 3;
localparam int CF_XCB = 4;
localparam int CF_YCB = 5;
localparam int CF_STYLE = 6;
localparam int CF_GUARD = 7;
localparam int CF_BASE = 8;
localparam int CF_STRIDE = 9;
localparam int CF_PRECINCT = 10;  // six resolutions
localparam int CF_ROI_SHIFT = 16;
localparam int CF_STEP = 20;  // sixteen bands

localparam int DESC_WORDS = 128;

// Build parameters read from BUILD
class hd_tb_limits;
  int coders      = 16;
  int cb_max_log2 = 6;
  int levels_max  = 5;
endclass

class hd_tb_comp;
  int unsigned precision         = 8;
  bit          is_signed         = 0;
  bit          irreversible      = 0;
  int unsigned levels            = 2;
  int unsigned xcb               = 4;
  int unsigned ycb               = 4;
  int unsigned style             = 0;
  int unsigned guard             = 2;
  int unsigned base              = 0;
  int unsigned stride            = 0;
  int unsigned ppx         [ 6]  = '{15, 15, 15, 15, 15, 15};
  int unsigned ppy         [ 6]  = '{15, 15, 15, 15, 15, 15};
  int unsigned roi_shift         = 0;
  int unsigned step_exp    [16];
  int unsigned step_mant   [16];
endclass

class hd_tb_job;
  string       name;

  // image and tiling on the reference grid
  int unsigned xsiz;
  int unsigned ysiz;
  int unsigned xosiz;
  int unsigned yosiz;
  int unsigned xtsiz;
  int unsigned ytsiz;
  int unsigned xtosiz;
  int unsigned ytosiz;
  int unsigned tile_col;
  int unsigned tile_row;
  int unsigned tiles_x;
  int unsigned tiles_y;

  // job control
  int unsigned ncomp                  = 1;
  bit          mct                    = 0;
  int unsigned prog                   = 0;
  int unsigned layers                 = 1;
  bit          sop                    = 0;
  bit          eph                    = 0;
  bit          first_tile             = 1;
  bit          last_tile              = 1;
  bit          tp_split               = 0;
  int unsigned out_addr;
  int unsigned out_cap;

  // region of interest and budgets
  int unsigned roi_enable             = 0;
  int unsigned roi_rect     [ 4] [4];
  int unsigned budget       [16];

  hd_tb_comp   comp         [ 4];

  // expectations filled in by the testbench
  int          expect_result          = -1;
  int          expect_flags           = -1;

  // bytes through each layer with every pass sent, zero when not measured
  longint      full_bytes   [16];

  function new(string name = "job");
    this.name = name;
    foreach (comp[c]) comp[c] = new();
  endfunction

  function hd_tb_job copy(string name);
    hd_tb_job other = new(name);
    other.xsiz          = xsiz;
    other.ysiz          = ysiz;
    other.xosiz         = xosiz;
    other.yosiz         = yosiz;
    other.xtsiz         = xtsiz;
    other.ytsiz         = ytsiz;
    other.xtosiz        = xtosiz;
    other.ytosiz        = ytosiz;
    other.tile_col      = tile_col;
    other.tile_row      = tile_row;
    other.tiles_x       = tiles_x;
    other.tiles_y       = tiles_y;
    other.ncomp         = ncomp;
    other.mct           = mct;
    other.prog          = prog;
    other.layers        = layers;
    other.sop           = sop;
    other.eph           = eph;
    other.first_tile    = first_tile;
    other.last_tile     = last_tile;
    other.tp_split      = tp_split;
    other.out_addr      = out_addr;
    other.out_cap       = out_cap;
    other.roi_enable    = roi_enable;
    other.roi_rect      = roi_rect;
    other.budget        = budget;
    other.expect_result = expect_result;
    other.expect_flags  = expect_flags;
    other.full_bytes    = full_bytes;
    foreach (comp[c]) begin
      other.comp[c].precision    = comp[c].precision;
      other.comp[c].is_signed    = comp[c].is_signed;
      other.comp[c].irreversible = comp[c].irreversible;
      other.comp[c].levels       = comp[c].levels;
      other.comp[c].xcb          = comp[c].xcb;
      other.comp[c].ycb          = comp[c].ycb;
      other.comp[c].style        = comp[c].style;
      other.comp[c].guard        = comp[c].guard;
      other.comp[c].base         = comp[c].base;
      other.comp[c].stride       = comp[c].stride;
      other.comp[c].ppx          = comp[c].ppx;
      other.comp[c].ppy          = comp[c].ppy;
      other.comp[c].roi_shift    = comp[c].roi_shift;
      other.comp[c].step_exp     = comp[c].step_exp;
      other.comp[c].step_mant    = comp[c].step_mant;
    end
    return other;
  endfunction

  // Tiles needed to cover the image from the tiling origin
  function void count_tiles();
    tiles_x = int'((longint'(xsiz) - xtosiz + xtsiz - 1) / xtsiz);
    tiles_y = int'((longint'(ysiz) - ytosiz + ytsiz - 1) / ytsiz);
  endfunction

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------

  function int unsigned tx0();
    longint t = longint'(xtosiz) + longint'(tile_col) * xtsiz;
    return (t > xosiz) ? int'(t) : xosiz;
  endfunction

  function int unsigned tx1();
    longint t = longint'(xtosiz) + longint'(tile_col + 1) * xtsiz;
    return (t < xsiz) ? int'(t) : xsiz;
  endfunction

  function int unsigned ty0();
    longint t = longint'(ytosiz) + longint'(tile_row) * ytsiz;
    return (t > yosiz) ? int'(t) : yosiz;
  endfunction

  function int unsigned ty1();
    longint t = longint'(ytosiz) + longint'(tile_row + 1) * ytsiz;
    return (t < ysiz) ? int'(t) : ysiz;
  endfunction

  function int unsigned tile_index();
    return tile_row * tiles_x + tile_col;
  endfunction

  function longint samples();
    return longint'(tx1() - tx0()) * (ty1() - ty0()) * ncomp;
  endfunction

  // Source byte address of sample (x, y) of component c
  function int unsigned sample_addr(int c, int unsigned x, int unsigned y);
    return comp[c].base + (y - yosiz) * comp[c].stride + 2 * (x - xosiz);
  endfunction

  // ---------------------------------------------------------------------------
  // Flat field list for the descriptor builder
  // ---------------------------------------------------------------------------

  function void to_fields(ref int fields[FIELDS]);
    int unsigned geometry[8];
    geometry = '{xsiz, ysiz, xosiz, yosiz, xtsiz, ytsiz, xtosiz, ytosiz};
    foreach (fields[i]) fields[i] = 0;
    foreach (geometry[i]) fields[FIELD_GEOMETRY+i] = geometry[i];
    fields[FIELD_TILE_COL]   = tile_col;
    fields[FIELD_TILE_ROW]   = tile_row;
    fields[FIELD_TILES_X]    = tiles_x;
    fields[FIELD_TILES_Y]    = tiles_y;
    fields[FIELD_NCOMP]      = ncomp;
    fields[FIELD_MCT]        = mct;
    fields[FIELD_PROG]       = prog;
    fields[FIELD_LAYERS]     = layers;
    fields[FIELD_SOP]        = sop;
    fields[FIELD_EPH]        = eph;
    fields[FIELD_FIRST]      = first_tile;
    fields[FIELD_LAST]       = last_tile;
    fields[FIELD_TP_SPLIT]   = tp_split;
    fields[FIELD_OUT_ADDR]   = out_addr;
    fields[FIELD_OUT_CAP]    = out_cap;
    fields[FIELD_ROI_ENABLE] = roi_enable;
    foreach (roi_rect[k, i]) fields[FIELD_ROI_RECT+4*k+i] = roi_rect[k][i];
    foreach (budget[l]) fields[FIELD_BUDGET+l] = budget[l];
    foreach (comp[c]) begin
      int f = FIELD_COMP + FIELD_COMP_STRIDE * c;
      fields[f+CF_PRECISION] = comp[c].precision;
      fields[f+CF_SIGNED]    = comp[c].is_signed;
      fields[f+CF_IRREV]     = comp[c].irreversible;
      fields[f+CF_LEVELS]    = comp[c].levels;
      fields[f+CF_XCB]       = comp[c].xcb;
      fields[f+CF_YCB]       = comp[c].ycb;
      fields[f+CF_STYLE]     = comp[c].style;
      fields[f+CF_GUARD]     = comp[c].guard;
      fields[f+CF_BASE]      = comp[c].base;
      fields[f+CF_STRIDE]    = comp[c].stride;
      for (int r = 0; r < 6; r++) fields[f+CF_PRECINCT+r] = comp[c].ppx[r] | (comp[c].ppy[r] << 8);
      fields[f+CF_ROI_SHIFT] = comp[c].roi_shift;
      for (int b = 0; b < 16; b++)
      fields[f+CF_STEP+b] = (comp[c].step_exp[b] << 16) | comp[c].step_mant[b];
    end
  endfunction

  function string describe();
    string text;
    text = $sformatf(
        "%s: image %0dx%0d+%0d+%0d tile %0dx%0d+%0d+%0d (%0d,%0d) bounds [%0d,%0d)x[%0d,%0d) comps %0d mct %0d layers %0d prog %0d",
        name,
        xsiz,
        ysiz,
        xosiz,
        yosiz,
        xtsiz,
        ytsiz,
        xtosiz,
        ytosiz,
        tile_col,
        tile_row,
        tx0(),
        tx1(),
        ty0(),
        ty1(),
        ncomp,
        mct,
        layers,
        prog
    );
    for (int c = 0; c < ncomp && c < 4; c++)
    text = {
      text,
      $sformatf(
          " | c%0d %0d%s %s lv %0d cb %0dx%0d style %02h g %0d",
          c,
          comp[c].precision,
          comp[c].is_signed ? "s" : "u",
          comp[c].irreversible ? "9/7" : "5/3",
          comp[c].levels,
          comp[c].xcb,
          comp[c].ycb,
          comp[c].style,
          comp[c].guard
      )
    };
    return text;
  endfunction
endclass
