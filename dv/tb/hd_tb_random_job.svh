// =============================================================================
// hd_tb_random_job.svh
// Constrained-random image and tile job
// =============================================================================

typedef enum int {
  BUDGET_NONE,
  BUDGET_LOOSE,
  BUDGET_TIGHT,
  BUDGET_CLOSE,
  BUDGET_TINY
} hd_tb_budget_e;

typedef enum int {
  VARY_NONE,
  VARY_ALL,
  VARY_FIRST_COMP
} hd_tb_vary_e;

// -----------------------------------------------------------------------------
// Per-component fields
// -----------------------------------------------------------------------------

// The simulator's randomize() does not solve constraints over array elements,
// so each component has its own scalar fields and constraint block; the
// values are copied into the component arrays after randomize()
`define HD_TB_COMP_FIELDS(c) \
  rand int unsigned      precision_``c; \
  rand bit               is_signed_``c; \
  rand bit               irreversible_``c; \
  rand int unsigned      levels_``c; \
  rand int unsigned      xcb_``c; \
  rand int unsigned      ycb_``c; \
  rand int unsigned      style_``c; \
  rand int unsigned      guard_``c;

`define HD_TB_COMP_COPY(c) \
  precision[c]    = precision_``c; \
  is_signed[c]    = is_signed_``c; \
  irreversible[c] = irreversible_``c; \
  levels[c]       = levels_``c; \
  xcb[c]          = xcb_``c; \
  ycb[c]          = ycb_``c; \
  style[c]        = style_``c; \
  guard[c]        = guard_``c;

// Levels are weighted per value, three times the weights of the ranges 0,
// 1 to 2 and 3 to 5; a value above the build's limit gets none, as it would
// be dropped from a range. A weighted range must hold a legal value, because
// the simulator picks the range before it solves.
`define HD_TB_COMP_CONSTRAINT(c) \
  constraint c_comp_``c { \
    precision_``c inside {[1 : 16]}; \
    levels_``c <= levels_max; \
    levels_``c dist { \
      0 := 3, \
      1 := (levels_max >= 1) ? 6 : 0, \
      2 := (levels_max >= 2) ? 6 : 0, \
      3 := (levels_max >= 3) ? 5 : 0, \
      4 := (levels_max >= 4) ? 5 : 0, \
      5 := (levels_max >= 5) ? 5 : 0 \
    }; \
    xcb_``c inside {[2 : cb_max_log2]}; \
    ycb_``c inside {[2 : cb_max_log2]}; \
    xcb_``c dist {2 := 1, 3 := 2, 4 := `HD_TB_CB_WEIGHT(4, 3), 5 := `HD_TB_CB_WEIGHT(5, 3), \
                  6 := `HD_TB_CB_WEIGHT(6, 2)}; \
    ycb_``c dist {2 := 1, 3 := 2, 4 := `HD_TB_CB_WEIGHT(4, 3), 5 := `HD_TB_CB_WEIGHT(5, 3), \
                  6 := `HD_TB_CB_WEIGHT(6, 2)}; \
    xcb_``c + ycb_``c <= 12; \
    style_``c < 64; \
    style_``c dist {0 := 50, [1 : 63] :/ 50}; \
    guard_``c inside {[1 : 7]}; \
    guard_``c dist {1 := 1, 2 := 6, 3 := 2, [4 : 7] :/ 1}; \
  }

// Weight of a code-block exponent, none above the build's largest
`define HD_TB_CB_WEIGHT(value, weight) ((cb_max_log2 >= value) ? weight : 0)

// Sample precision and sign weights
`define HD_TB_PRECISION_DIST {[1 : 4] :/ 10, [5 : 8] :/ 30, [9 : 12] :/ 35, [13 : 15] :/ 15, 16 := 10}
`define HD_TB_SIGNED_DIST {0 := 7, 1 := 3}

class hd_tb_random_job;
  hd_tb_limits           limits;
  hd_tb_rand             rng;
  int                    tile_max         = 48;
  int                    samples_max      = 6144;
  int                    levels_max       = 5;
  int                    cb_max_log2      = 6;

  // Image and tile origins spread over the whole 32-bit grid
  bit                    far_grid         = 0;

  // component values after randomize()
  int unsigned           precision        [4];
  bit                    is_signed        [4];
  bit                    irreversible     [4];
  int unsigned           levels           [4];
  int unsigned           xcb              [4];
  int unsigned           ycb              [4];
  int unsigned           style            [4];
  int unsigned           guard            [4];

  // components
  rand int unsigned      ncomp;
  rand bit               mct;
  rand bit               lossy;
  rand bit               mixed;
  `HD_TB_COMP_FIELDS(0)
  `HD_TB_COMP_FIELDS(1)
  `HD_TB_COMP_FIELDS(2)
  `HD_TB_COMP_FIELDS(3)
  rand bit               small_precincts;
  rand int               step_offset;

  // geometry
  rand int unsigned      width;
  rand int unsigned      height;
  rand int unsigned      across;
  rand int unsigned      down;
  rand int unsigned      origin_kind;

  // coding
  rand int unsigned      prog;
  rand bit               sop;
  rand bit               eph;
  rand bit               tp_split;
  rand int unsigned      layers;
  rand hd_tb_budget_e    budget_kind;
  rand bit               last_open;
  rand int unsigned      roi_count;
  rand bit               roi_deep;
  rand hd_tb_vary_e      vary;
  rand hd_tb_image_kind_e kind;
  rand int unsigned      noise;
  rand int unsigned      salt;

  // ---------------------------------------------------------------------------
  // Constraints
  // ---------------------------------------------------------------------------

  // A dist weights a value range that the other constraints must then
  // allow, so a variable tied to another one has its weights only while it
  // is free: mct only with three or more components
  constraint c_components {
    ncomp inside {[1 : 4]};
    ncomp dist {1 := 3, 2 := 1, 3 := 4, 4 := 2};
    ncomp < 3 -> !mct;
    ncomp >= 3 -> mct dist {0 := 4, 1 := 6};
    mixed dist {0 := 7, 1 := 3};
  }

  `HD_TB_COMP_CONSTRAINT(0)
  `HD_TB_COMP_CONSTRAINT(1)
  `HD_TB_COMP_CONSTRAINT(2)
  `HD_TB_COMP_CONSTRAINT(3)

  // components 1 and 2 are free when mixed without mct, component 3 when
  // mixed
  constraint c_precision {
    precision_0 dist `HD_TB_PRECISION_DIST;
    is_signed_0 dist `HD_TB_SIGNED_DIST;
    (mixed && !mct) -> {
      precision_1 dist `HD_TB_PRECISION_DIST;
      precision_2 dist `HD_TB_PRECISION_DIST;
      is_signed_1 dist `HD_TB_SIGNED_DIST;
      is_signed_2 dist `HD_TB_SIGNED_DIST;
    }
    mixed -> {
      precision_3 dist `HD_TB_PRECISION_DIST;
      is_signed_3 dist `HD_TB_SIGNED_DIST;
    }
    !mixed -> (precision_1 == precision_0 && precision_2 == precision_0 &&
               precision_3 == precision_0);
    !mixed -> (is_signed_1 == is_signed_0 && is_signed_2 == is_signed_0 &&
               is_signed_3 == is_signed_0);
    mct -> (precision_1 == precision_0 && precision_2 == precision_0);
    mct -> (is_signed_1 == is_signed_0 && is_signed_2 == is_signed_0);
  }

  constraint c_transform {
    lossy dist {0 := 6, 1 := 4};
    !lossy -> (irreversible_0 == 0 && irreversible_1 == 0 && irreversible_2 == 0 &&
               irreversible_3 == 0);
    lossy -> irreversible_0 == 1;
    mct -> (irreversible_1 == irreversible_0 && irreversible_2 == irreversible_0);
    step_offset inside {[-5 : 3]};
    step_offset dist {[-5 : -1] :/ 30, 0 := 30, 1 := 25, [2 : 3] :/ 15};
  }

  constraint c_coding {
    small_precincts dist {0 := 6, 1 := 4};
  }

  constraint c_geometry {
    width inside {[1 : tile_max]};
    height inside {[1 : tile_max]};
    width dist {[1 : 8] :/ 20, [9 : 32] :/ 50, [33 : tile_max] :/ 30};
    height dist {[1 : 8] :/ 20, [9 : 32] :/ 50, [33 : tile_max] :/ 30};
    across inside {[1 : 3]};
    down inside {[1 : 3]};
    across dist {1 := 7, 2 := 2, 3 := 1};
    down dist {1 := 7, 2 := 2, 3 := 1};
    across <= width;
    down <= height;
    origin_kind inside {[0 : 2]};
    origin_kind dist {0 := 3, 1 := 4, 2 := 3};
  }

  // width, height and ncomp are bounded above, so the product stays far
  // below 32 bits
  constraint c_size {
    width * height * ncomp <= samples_max;
  }

  constraint c_packets {
    prog inside {[0 : 4]};
    sop dist {0 := 3, 1 := 1};
    eph dist {0 := 3, 1 := 1};
    tp_split dist {0 := 3, 1 := 1};
    prog == 3 -> !tp_split;
    layers inside {[1 : 16]};
    layers dist {1 := 40, [2 : 4] :/ 35, [5 : 15] :/ 15, 16 := 10};
    layers >= 2 -> budget_kind dist {
      BUDGET_NONE := 40,
      BUDGET_LOOSE := 10,
      BUDGET_TIGHT := 30,
      BUDGET_CLOSE := 10,
      BUDGET_TINY := 10
    };
    layers < 2 -> budget_kind dist {
      BUDGET_NONE := 40,
      BUDGET_LOOSE := 10,
      BUDGET_TIGHT := 30,
      BUDGET_TINY := 10
    };
    layers < 2 -> budget_kind != BUDGET_CLOSE;
    last_open dist {0 := 1, 1 := 1};
  }

  constraint c_roi {
    roi_count inside {[0 : 4]};
    roi_count dist {0 := 75, [1 : 4] :/ 25};
    roi_deep dist {0 := 6, 1 := 4};
  }

  constraint c_image {
    ncomp >= 2 -> vary dist {VARY_NONE := 7, VARY_ALL := 2, VARY_FIRST_COMP := 1};
    ncomp < 2 -> vary dist {VARY_NONE := 7, VARY_ALL := 2};
    vary == VARY_FIRST_COMP -> ncomp >= 2;
    kind dist {IMG_SMOOTH := 40, IMG_EDGES := 15, IMG_ZERO := 10, IMG_NOISE := 20, IMG_BRIGHT := 15};
    noise inside {[0 : 64]};
  }

  function new(hd_tb_limits limits);
    this.limits = limits;
  endfunction

  // Limits as plain fields, for the constraints
  function void pre_randomize();
    levels_max  = limits.levels_max;
    cb_max_log2 = limits.cb_max_log2;
  endfunction

  // Payload values come from a generator seeded by one random field, so a
  // job stays reproducible without array constraints.
  function void post_randomize();
    `HD_TB_COMP_COPY(0)
    `HD_TB_COMP_COPY(1)
    `HD_TB_COMP_COPY(2)
    `HD_TB_COMP_COPY(3)
    rng = new(salt);
  endfunction

  // ---------------------------------------------------------------------------
  // Band helpers
  // ---------------------------------------------------------------------------

  // Gain exponent of band b in QCD order
  static function int band_gain(int b);
    if (b == 0) return 0;
    return ((b - 1) % 3 == 2) ? 2 : 1;
  endfunction

  // Largest Mb over the bands of component c of a job
  static function int largest_mb(hd_tb_job job, int c);
    int most = 0;
    for (int b = 0; b <= 3 * job.comp[c].levels; b++) begin
      int eps;
      if (job.comp[c].irreversible) eps = job.comp[c].step_exp[b];
      else eps = job.comp[c].precision + band_gain(b) + ((job.mct && (c == 1 || c == 2)) ? 1 : 0);
      if (job.comp[c].guard + eps - 1 > most) most = job.comp[c].guard + eps - 1;
    end
    return most;
  endfunction

  // ---------------------------------------------------------------------------
  // Job template
  // ---------------------------------------------------------------------------

  function void set_steps(hd_tb_job job, int c);
    for (int b = 0; b < 16; b++) begin
      int eps = int'(job.comp[c].precision) + band_gain(b) + step_offset + rng.range(-1, 1);
      int top = int'(job.comp[c].precision) + 16;
      if (top > 31) top = 31;
      if (eps > top) eps = top;
      if (eps + int'(job.comp[c].guard) - 1 > 30) eps = 31 - job.comp[c].guard;
      if (eps < 0) eps = 0;
      job.comp[c].step_exp[b]  = eps;
      job.comp[c].step_mant[b] = rng.range(0, 2047);
    end
  endfunction

  function void set_precincts(hd_tb_job job, int c);
    for (int r = 0; r < 6; r++) begin
      if (small_precincts && rng.chance(70)) begin
        job.comp[c].ppx[r] = rng.range(r == 0 ? 0 : 1, 6);
        job.comp[c].ppy[r] = rng.range(r == 0 ? 0 : 1, 6);
      end else begin
        job.comp[c].ppx[r] = 15;
        job.comp[c].ppy[r] = 15;
      end
    end
  endfunction

  // Coding values of component c, drawn again for a later tile
  function void draw_coding(hd_tb_job job, int c);
    job.comp[c].levels = rng.range(0, limits.levels_max);
    job.comp[c].xcb    = rng.range(2, limits.cb_max_log2);
    job.comp[c].ycb    = rng.range(2, limits.cb_max_log2);
    if (job.comp[c].xcb + job.comp[c].ycb > 12) job.comp[c].ycb = 12 - job.comp[c].xcb;
    job.comp[c].style = rng.chance(50) ? job.comp[c].style : rng.range(0, 63);
    job.comp[c].guard = rng.range(1, 4);
    set_precincts(job, c);
    if (job.comp[c].irreversible) set_steps(job, c);
  endfunction

  // ---------------------------------------------------------------------------
  // Far-grid geometry
  // ---------------------------------------------------------------------------

  function longint unsigned wide_range(longint unsigned lo, longint unsigned hi);
    longint unsigned draw = {rng.next(), rng.next()};
    if (hi <= lo) return lo;
    return lo + draw % (hi - lo + 1);
  endfunction

  // Exponent of a precinct or code-block step on the reference grid, from
  // a random component and resolution of the job
  function int cell_step(hd_tb_job job, bit vertical);
    int c      = rng.range(0, job.ncomp - 1);
    int levels = job.comp[c].levels;
    int r      = rng.range(0, levels);
    int pp     = vertical ? job.comp[c].ppy[r] : job.comp[c].ppx[r];
    int cb     = vertical ? job.comp[c].ycb : job.comp[c].xcb;
    int nb     = (r == 0) ? levels : levels - r + 1;
    int block  = (r == 0) ? pp : pp - 1;
    if (rng.chance(50)) return pp + levels - r;
    return ((cb < block) ? cb : block) + nb;
  endfunction

  // One axis of an image far out on the grid. The image origin lies near
  // zero, near a multiple of 2^16 cells of a precinct or block step, between
  // 2^29 and 2^32, or with the last sample at 2^32 - 1. The tile origin of a
  // single tile lies just before the image, near zero or on a 2^16 boundary,
  // and a grid of several tiles starts inside its first tile.
  function void far_axis(int unsigned extent, int unsigned tile_extent, int unsigned pieces,
                         int step, output int unsigned origin, output int unsigned size,
                         output int unsigned tile_origin, output int unsigned tile_size);
    longint unsigned top = 64'hFFFF_FFFF - extent;
    longint unsigned value;
    longint unsigned spacing;
    longint unsigned tile_start;
    case (rng.range(0, 3))
      0: value = rng.range(0, 300);
      1: begin
        if (16 + step <= 31) begin
          spacing = longint'(1) << (16 + step);
          value   = wide_range(1, top / spacing) * spacing + rng.range(0, 80);
          value   = (value >= 40) ? value - 40 : 0;
        end else value = wide_range(longint'(1) << 29, top);
      end
      2: value = wide_range(longint'(1) << 29, top);
      default: value = top;
    endcase
    if (value > top) value = top;
    origin = 32'(value);
    size   = 32'(value + extent);

    if (pieces > 1) begin
      tile_size   = tile_extent;
      tile_origin = 32'(value - rng.range(0, (value < tile_extent - 1) ? int'(value) : tile_extent - 1));
      return;
    end
    case (rng.range(0, 2))
      0: tile_start = value - rng.range(0, (value < 64) ? int'(value) : 64);
      1: tile_start = rng.range(0, (value < 300) ? int'(value) : 300);
      default: tile_start = (value >> 16) << 16;
    endcase
    tile_origin = 32'(tile_start);
    value       = longint'(size) - tile_start + rng.range(0, 16);
    tile_size   = 32'((value > 64'hFFFF_FFFF) ? 64'hFFFF_FFFF : value);
  endfunction

  // Image and tile grid on the reference grid
  function void set_geometry(hd_tb_job job);
    int tile_width  = (width + across - 1) / across;
    int tile_height = (height + down - 1) / down;
    if (far_grid) begin
      far_axis(width, tile_width, across, cell_step(job, 0), job.xosiz, job.xsiz, job.xtosiz,
               job.xtsiz);
      far_axis(height, tile_height, down, cell_step(job, 1), job.yosiz, job.ysiz, job.ytosiz,
               job.ytsiz);
      job.count_tiles();
      return;
    end
    case (origin_kind)
      0: begin
        job.xosiz = 0;
        job.yosiz = 0;
      end
      1: begin
        job.xosiz = 2 * rng.range(0, 40) + 1;
        job.yosiz = 2 * rng.range(0, 40) + rng.range(0, 1);
      end
      default: begin
        job.xosiz = rng.range(0, 300);
        job.yosiz = rng.range(0, 300);
      end
    endcase
    if (across == 1 && down == 1) begin
      job.xtosiz = job.xosiz - rng.range(0, job.xosiz < 64 ? job.xosiz : 64);
      job.ytosiz = job.yosiz - rng.range(0, job.yosiz < 64 ? job.yosiz : 64);
      job.xsiz   = job.xosiz + width;
      job.ysiz   = job.yosiz + height;
      job.xtsiz  = job.xsiz - job.xtosiz + rng.range(0, 16);
      job.ytsiz  = job.ysiz - job.ytosiz + rng.range(0, 16);
    end else begin
      // the first tile holds the image origin, anywhere inside it
      job.xtsiz  = tile_width;
      job.ytsiz  = tile_height;
      job.xtosiz = job.xosiz - rng.range(0, job.xosiz < tile_width - 1 ? job.xosiz : tile_width - 1);
      job.ytosiz = job.yosiz - rng.range(0, job.yosiz < tile_height - 1 ? job.yosiz : tile_height - 1);
      job.xsiz   = job.xosiz + width;
      job.ysiz   = job.yosiz + height;
    end
    job.count_tiles();
  endfunction

  function hd_tb_job make_template(string name);
    hd_tb_job job = new(name);
    job.ncomp    = ncomp;
    job.mct      = mct;
    job.prog     = prog;
    job.layers   = layers;
    job.sop      = sop;
    job.eph      = eph;
    job.tp_split = tp_split;
    for (int c = 0; c < 4; c++) begin
      job.comp[c].precision    = precision[c];
      job.comp[c].is_signed    = is_signed[c];
      job.comp[c].irreversible = irreversible[c];
      job.comp[c].levels       = levels[c];
      job.comp[c].xcb          = xcb[c];
      job.comp[c].ycb          = ycb[c];
      job.comp[c].style        = style[c];
      job.comp[c].guard        = guard[c];
      set_precincts(job, c);
      set_steps(job, c);
    end

    // the S2 shape needs component 1 to differ from COD in the main header
    if (vary == VARY_FIRST_COMP && job.comp[1].levels == job.comp[0].levels &&
        job.comp[1].style == job.comp[0].style)
      job.comp[1].style = job.comp[0].style ^ 6'h08;
    set_geometry(job);
    return job;
  endfunction

  // ---------------------------------------------------------------------------
  // Per-tile values
  // ---------------------------------------------------------------------------

  // Later tiles get other coding and quantization values. MCT components
  // keep one transform, as the refusal rules require.
  function void vary_tile(hd_tb_job job);
    if (vary == VARY_NONE) return;
    if (!rng.chance(70)) return;
    if (vary == VARY_FIRST_COMP) begin
      draw_coding(job, 0);
      return;
    end
    for (int c = 0; c < job.ncomp; c++) if (rng.chance(60)) draw_coding(job, c);
    job.prog   = rng.range(0, 4);
    job.layers = rng.range(1, 4);
    job.sop    = rng.chance(50);
    job.eph    = rng.chance(50);
    if (job.prog == 3) job.tp_split = 0;
  endfunction

  // ROI rectangles relative to the tile origin, at the max-shift value or
  // at the deepest shift that the plane limit allows
  function void set_roi(hd_tb_job job);
    int tile_width  = job.tx1() - job.tx0();
    int tile_height = job.ty1() - job.ty0();
    job.roi_enable = 0;
    for (int c = 0; c < 4; c++) job.comp[c].roi_shift = 0;
    if (roi_count == 0) return;
    for (int k = 0; k < roi_count; k++) begin
      int x0 = rng.range(0, tile_width);
      int y0 = rng.range(0, tile_height);
      job.roi_rect[k][0] = x0;
      job.roi_rect[k][1] = y0;
      job.roi_rect[k][2] = x0 + rng.range(0, tile_width);
      job.roi_rect[k][3] = y0 + rng.range(0, tile_height);
      job.roi_enable[k]  = 1'b1;

      // far out on the grid a rectangle may reach the field's limit, so
      // that tile origin plus corner passes 2^32
      if (far_grid && rng.chance(30)) job.roi_rect[k][2] = 16'hFFFF;
      if (far_grid && rng.chance(30)) job.roi_rect[k][3] = 16'hFFFF;
    end
    for (int c = 0; c < job.ncomp; c++) begin
      int mb = largest_mb(job, c);
      int shift = roi_deep ? 50 - mb : mb;
      if (shift > 31) shift = 31;
      if (shift < mb || mb + shift > 50) continue;
      if (c == 0 || rng.chance(70)) job.comp[c].roi_shift = shift;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Budgets from the sizes of an unbudgeted run
  // ---------------------------------------------------------------------------

  // full_bytes[l] is the tile's byte count through layer l with every pass
  // in it, measured by the environment beforehand
  function void set_budgets(hd_tb_job job);
    longint full[16] = job.full_bytes;
    longint top;
    int     count = job.layers;
    real    fraction[$];
    foreach (job.budget[l]) job.budget[l] = 0;
    if (budget_kind == BUDGET_NONE || count < 1 || full[count-1] == 0) return;
    top = full[count-1];
    case (budget_kind)
      BUDGET_LOOSE:
      for (int l = 0; l < count; l++) job.budget[l] = full[l] + rng.range(0, 200);
      BUDGET_TINY: begin
        job.budget[0] = rng.range(1, 14);
        for (int l = 1; l < count; l++)
        job.budget[l] = job.budget[l-1] + rng.range(0, int'(top / count) + 1);
      end
      default: begin
        for (int l = 0; l < count; l++) fraction.push_back(0.05 + 0.9 * rng.unit());
        fraction.sort();
        for (int l = 0; l < count; l++) job.budget[l] = 20 + int'(fraction[l] * real'(top));
        if (budget_kind == BUDGET_CLOSE)
          for (int l = 1; l < count; l += 2)
          job.budget[l] = job.budget[l-1] + rng.range(0, 24);
        for (int l = 1; l < count; l++)
        if (job.budget[l] < job.budget[l-1]) job.budget[l] = job.budget[l-1];
      end
    endcase
    if (last_open && count > 1) job.budget[count-1] = 0;
  endfunction

  function string describe();
    return $sformatf(
        "%0dx%0d in %0dx%0d tiles, origin %0d, %s%s, budgets %s, roi %0d%s, vary %s, %s noise %0d",
        width,
        height,
        across,
        down,
        origin_kind,
        lossy ? "9/7" : "5/3",
        mct ? " mct" : "",
        budget_kind.name(),
        roi_count,
        roi_deep ? " deep" : "",
        vary.name(),
        kind.name(),
        noise
    );
  endfunction
endclass
