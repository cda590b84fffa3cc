// =============================================================================
// lane_tb_gen.svh
// Block generator with expected results from the model
// =============================================================================

class lane_tb_gen;

  // data kinds
  localparam int KindZero = 0;
  localparam int KindNoise = 1;
  localparam int KindBright = 2;
  localparam int KindSmooth = 3;
  localparam int KindSparse = 4;
  localparam int Kinds = 5;
  // high-band noise of the target tiles, made only by the target mode
  localparam int KindBand = 5;

  lane_tb_rand rng;
  hd_model_mem mem;
  hd_model     model;

  // settings from plusargs
  string       mode;
  int          style;
  int          roi_percent;
  int          small_area_percent;
  int          flush_every;
  int          side_max;
  int          cb_max_log2;
  int          carry_tries;
  int          style_mask;
  int          ff_kinds;
  int          ff_tries;
  bit          roi_full;
  string       search_error;
  lane_tb_case directed_cases     [$];

  int unsigned next_addr;
  int          shapes             [$][2];
  int          made;

  function new(longint unsigned seed, int cb_max_log2_in);
    rng = new(seed, 1);
    mem = new();
    model = new(mem, LEVELS_MAX_DEF, cb_max_log2_in);
    cb_max_log2 = cb_max_log2_in;
    mode = "random";
    style = 0;
    roi_percent = 0;
    small_area_percent = 0;
    flush_every = 0;
    side_max = 1 << cb_max_log2;
    carry_tries = 40000;
    style_mask = 63;
    ff_kinds = (1 << lane_tb_ends::Kinds) - 1;
    ff_tries = 40000;
    roi_full = 0;
    search_error = "";
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("style=%d", style));
    void'($value$plusargs("roi=%d", roi_percent));
    void'($value$plusargs("small_area=%d", small_area_percent));
    void'($value$plusargs("flush_every=%d", flush_every));
    void'($value$plusargs("side_max=%d", side_max));
    void'($value$plusargs("carry_tries=%d", carry_tries));
    void'($value$plusargs("style_mask=%d", style_mask));
    void'($value$plusargs("ff_kinds=%d", ff_kinds));
    void'($value$plusargs("ff_tries=%d", ff_tries));
    next_addr = 32'h2000_0000 + 32'(rng.below(4096) * 4096);
    made = 0;
    build_shapes();
  endfunction

  // ---------------------------------------------------------------------------
  // Shape list of the sweep
  // ---------------------------------------------------------------------------

  // Every nominal size from 4x4 up, then one-sample rows, columns and corners
  function void build_shapes();
    for (int y = 2; y <= cb_max_log2; y++)
    for (int x = 2; x <= cb_max_log2; x++) shapes.push_back('{1 << x, 1 << y});
    for (int e = 2; e <= cb_max_log2; e++) begin
      shapes.push_back('{1, 1 << e});
      shapes.push_back('{1 << e, 1});
      shapes.push_back('{(1 << e) - 1, (1 << e) - 3});
    end
    shapes.push_back('{1, 1});
    shapes.push_back('{2, 3});
    shapes.push_back('{3, 1});
  endfunction

  // ---------------------------------------------------------------------------
  // Addresses and areas
  // ---------------------------------------------------------------------------

  // Half of the regions start a few beats below a 4 KB boundary, so a burst
  // that ignored the page rule would be caught.
  function int unsigned alloc(int unsigned size);
    int unsigned base;
    if (rng.chance(50)) next_addr = ((next_addr + 4095) & ~32'hFFF) + 4096 - 16 * rng.range(1, 6);
    else next_addr = next_addr + 16 * rng.range(0, 4);
    base = next_addr;
    next_addr = next_addr + ((size + 15) & ~32'hF) + 16;
    return base;
  endfunction

  static function int unsigned code_bound(int xcb, int ycb, int planes);
    longint unsigned n;
    longint unsigned body;
    n = longint'(1) << (xcb + ycb);
    body = n * (planes + 2) * 9 / 64 + 8 * (3 * planes - 2) + 32;
    return int'(16 * ((body + 15) / 16));
  endfunction

  static function int unsigned table_bound(int planes);
    return 16 + 16 * ((3 * planes - 2 + 1) / 2);
  endfunction

  static function int exponent_of(int side);
    int e;
    e = 2;
    while ((1 << e) < side) e++;
    return e;
  endfunction

  // ---------------------------------------------------------------------------
  // Coefficients
  // ---------------------------------------------------------------------------

  function int unsigned magnitude(int kind, int mb, int x, int y, int width, int height,
                                  int bright_x, int bright_y);
    int unsigned     top;
    longint unsigned value;
    top = (mb >= 32) ? 32'hFFFF_FFFF : (32'd1 << mb) - 1;
    case (kind)
      KindNoise: return int'(rng.next() & top);
      KindBright: return (x == bright_x && y == bright_y) ? top : 0;
      KindSmooth: begin
        value = longint'(top >> 1) * longint'((x + 2 * y) % 48) / 47;
        value = value + rng.below(4);
        return (value > top) ? top : int'(value);
      end
      KindSparse: return rng.chance(6) ? int'(rng.next() & top) : 0;
      KindBand: begin
        // four uniform draws give a bell shape, about 2^(Mb - 6) wide
        value = 0;
        for (int i = 0; i < 4; i++) value = value + rng.below(1 << (mb - 5));
        value = (value > 2 * (1 << (mb - 5))) ? value - 2 * (1 << (mb - 5)) :
            2 * (1 << (mb - 5)) - value;
        return (value > top) ? top : int'(value);
      end
      default: return 0;
    endcase
  endfunction

  function void fill_area(lane_tb_case item, int kind, bit roi, int roi_box[4]);
    int                 stride;
    int                 bright_x;
    int                 bright_y;
    int unsigned        mag;
    logic        [31:0] word;
    stride = 1 << item.blk.xcb;
    item.area = new[stride * item.blk.height];
    bright_x = rng.below(item.blk.width);
    bright_y = rng.below(item.blk.height);
    for (int y = 0; y < item.blk.height; y++)
    for (int x = 0; x < stride; x++) begin
      // padding words carry junk, which the lane must never read
      if (x >= item.blk.width) begin
        item.area[y*stride+x] = rng.word();
        continue;
      end
      mag = magnitude(kind, item.blk.mb, x, y, item.blk.width, item.blk.height, bright_x, bright_y);
      word = {2'b00, mag[MAG_W-1:0]};
      if (mag != 0 && rng.chance(50)) word[COEF_SIGN_BIT] = 1'b1;
      if (roi && x >= roi_box[0] && x < roi_box[2] && y >= roi_box[1] && y < roi_box[3])
        word[COEF_ROI_BIT] = 1'b1;
      item.area[y*stride+x] = word;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // One case
  // ---------------------------------------------------------------------------

  function lane_tb_case make(int width, int height, int mb, int band, int kind, int style_bits,
                             bit roi);
    lane_tb_case item;
    int          xcb;
    int          ycb;
    int          nb;
    int          shift;
    int          planes;
    int          weight;
    int          roi_box[4];
    item = new();
    item.number = made++;
    xcb = exponent_of(width);
    ycb = exponent_of(height);
    if (xcb < cb_max_log2 && rng.chance(25)) xcb++;
    if (xcb + ycb > 12) xcb = 12 - ycb;

    // ROI shift at least Mb, so every background magnitude is below 2^s
    shift = 0;
    if (roi) begin
      if (mb > 25) mb = 25;
      shift = rng.range(mb, (50 - mb < 31) ? 50 - mb : 31);
      roi_box[0] = rng.below(width);
      roi_box[1] = rng.below(height);
      roi_box[2] = rng.range(roi_box[0] + 1, width);
      roi_box[3] = rng.range(roi_box[1] + 1, height);
      if (roi_full) begin
        shift = (50 - mb < 31) ? 50 - mb : 31;
        roi_box = '{0, 0, width, height};
      end
    end
    planes = mb + shift;

    item.blk = '0;
    item.blk.slot = SLOT_W'(rng.below(3));
    item.blk.seq = 4'(rng.next());
    item.blk.index = BLOCK_W'(rng.next());
    item.blk.comp = COMP_W'(rng.next());
    item.blk.band = hd_band_e'(band);
    nb = (band == 0) ? rng.range(0, 5) : rng.range(1, 5);
    item.blk.res = RES_W'((band == 0) ? 0 : 6 - nb);
    item.blk.width = 7'(width);
    item.blk.height = 7'(height);
    item.blk.xcb = 3'(xcb);
    item.blk.mb = PLANE_W'(mb);
    item.blk.roi_shift = 5'(shift);
    item.blk.style = STYLE_W'(style_bits);
    item.blk.irreversible = rng.chance(50);
    if (item.blk.irreversible)
      weight = hd_model_tables::wl97[nb][band] + 2 * (256 * rng.range(
          -3, 8
      ) + hd_model_tables::lt[rng.below(
          256
      )]);
    else weight = hd_model_tables::wl53[nb][band];
    item.blk.log_weight = LOGW_W'(weight);
    item.blk.coef_addr  = 32'(rng.next()) & ~32'hF;
    item.blk.code_area  = 24'(code_bound(xcb, ycb, planes));
    if (rng.chance(small_area_percent))
      item.blk.code_area = 24'(16 * rng.range(
          1, (item.blk.code_area / 48 > 1) ? item.blk.code_area / 48 : 1
      ));
    item.table_span = table_bound(planes);
    item.blk.code_addr = alloc(item.blk.code_area);
    item.blk.table_addr = alloc(item.table_span);

    item.kind = roi ? {kind_name(kind), " roi"} : kind_name(kind);
    fill_area(item, kind, roi, roi_box);
    item.expected = model.code_lane_block(item.blk, item.area);
    item.expected.pass_table(item.table_bytes);
    item.flush_target = (flush_every > 0) && (item.number % flush_every == flush_every - 1);
    return item;
  endfunction

  static function string kind_name(int kind);
    case (kind)
      KindZero:   return "zero";
      KindNoise:  return "noise";
      KindBright: return "bright";
      KindSmooth: return "smooth";
      KindBand:   return "band";
      default:    return "sparse";
    endcase
  endfunction

  // -2 walks all 64 combinations in block order
  function int pick_style();
    if (style == -2) return made % 64 & style_mask;
    return (style < 0) ? rng.below(64) & style_mask : style;
  endfunction

  function int pick_side();
    int e;
    e = rng.range(2, exponent_of(side_max));
    if (rng.chance(60)) return 1 << e;
    return rng.range(1, 1 << e);
  endfunction

  // ---------------------------------------------------------------------------
  // Next case by test mode
  // ---------------------------------------------------------------------------

  function lane_tb_case next_case();
    int n;
    int width;
    int height;
    bit roi;
    n   = made;
    roi = rng.chance(roi_percent);
    case (mode)
      "sweep": begin
        width  = shapes[n%shapes.size()][0];
        height = shapes[n%shapes.size()][1];
        return make(width, height, 1 + (n * 7) % 30, n % 4, (n / 3) % Kinds, pick_style(), roi);
      end
      "data": begin
        width  = (n < Kinds || rng.chance(50)) ? side_max : pick_side();
        height = (n < Kinds || rng.chance(50)) ? side_max : pick_side();
        return make(
            width,
            height,
            (n < Kinds) ? 30 : rng.range(
                1, 30
            ),
            rng.below(
                4
            ),
            n % Kinds,
            pick_style(),
            roi
        );
      end
      "target": begin
        // 64 x 64 high-band blocks of 12-bit lossless target tiles
        return make(side_max, side_max, 14, rng.range(1, 3), KindBand, pick_style(), roi);
      end
      "mb": begin
        return make(
            pick_side(),
            pick_side(),
            1 + n % 30,
            rng.below(
                4
            ),
            rng.chance(
                50
            ) ? KindNoise : KindSmooth,
            pick_style(),
            roi
        );
      end
      "roi_max": begin
        // full-scale ROI at the largest shift, then a block with no one bit
        roi_full = n % 2 == 0;
        return make(
            (n % 4 == 0) ? side_max : pick_side(),
            (n % 4 == 0) ? side_max : pick_side(),
            (n % 2 == 0) ? rng.range(19, 25) : rng.range(1, 30),
            rng.below(4),
            (n % 2 == 0) ? KindNoise : KindZero,
            pick_style(),
            n % 2 == 0
        );
      end
      "t4": begin
        // one large block, then small ones, under the stall the
        // environment starts as the large block ends
        if (n % 6 == 0) return make(side_max, side_max, rng.range(8, 14), rng.below(4), KindNoise,
                                    pick_style(), roi);
        return make(
            4 << rng.below(2), 4 << rng.below(2), rng.range(1, 12), rng.below(4), KindNoise,
            pick_style(), roi
        );
      end
      "ff": begin
        if (n == 0 && !ff_search()) return null;
        if (directed_cases.size() > 0) return directed_cases.pop_front();
        return make(
            pick_side(), pick_side(), rng.range(1, 14), rng.below(4), KindNoise, pick_style(), roi
        );
      end
      "carry": begin
        if (n == 0) return carry_case();
        return make(
            pick_side(), pick_side(), rng.range(1, 12), rng.below(4), KindNoise, pick_style(), roi
        );
      end
      default: begin
        return make(
            pick_side(),
            pick_side(),
            rng.range(
                1, 30
            ),
            rng.below(
                4
            ),
            rng.below(
                Kinds
            ),
            pick_style(),
            roi
        );
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Pass and segment ends on 0xFF
  // ---------------------------------------------------------------------------

  // Small noisy blocks are coded by the model and replayed until every kind
  // of end asked for by +ff_kinds has turned up once. The first block of
  // each kind is kept, in kind order.
  function bit ff_search();
    lane_tb_ends  probe;
    lane_tb_case  item;
    lane_tb_case  first [lane_tb_ends::Kinds];
    byte unsigned replayed[$];
    int           want;
    int           bits;
    int           kind;
    bit           same;
    probe = new();
    foreach (first[k]) first[k] = null;
    for (int attempt = 0; attempt < ff_tries; attempt++) begin
      want = -1;
      for (int k = 0; k < lane_tb_ends::Kinds; k++)
      if (ff_kinds[k] && first[k] == null && want < 0) want = k;
      if (want < 0) break;
      kind = want;
      bits = rng.below(64) & style_mask;
      if (lane_tb_ends::needs_bypass(kind)) bits |= 1 << STYLE_BYPASS;
      if (lane_tb_ends::needs_predictable(kind)) bits |= 1 << STYLE_PTERM;
      if (lane_tb_ends::bars_predictable(kind)) bits &= ~(1 << STYLE_PTERM);
      made = 0;
      item = make(rng.range(1, 16), rng.range(1, 16),
                  lane_tb_ends::needs_bypass(kind) ? rng.range(5, 14) : rng.range(2, 12),
                  rng.below(4), rng.chance(80) ? KindNoise : KindSparse, bits, 0);
      probe.replay(item.expected.syms, item.blk.style[STYLE_PTERM], replayed);
      same = replayed.size() == item.expected.data.size();
      foreach (replayed[i]) if (same && replayed[i] != item.expected.data[i]) same = 0;
      if (!same) continue;
      for (int k = 0; k < lane_tb_ends::Kinds; k++) begin
        if (!ff_kinds[k] || first[k] != null || !probe.found[k]) continue;
        first[k] = item;
        item.kind = $sformatf("%s, found after %0d blocks", lane_tb_ends::name(k), attempt + 1);
        break;
      end
    end
    for (int k = 0; k < lane_tb_ends::Kinds; k++) begin
      if (!ff_kinds[k]) continue;
      if (first[k] == null) begin
        search_error = $sformatf("no block with an %s in %0d tries", lane_tb_ends::name(k),
                                 ff_tries);
        return 0;
      end
      first[k].number = directed_cases.size();
      directed_cases.push_back(first[k]);
    end
    made = directed_cases.size();
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Carry into 0xFF at termination
  // ---------------------------------------------------------------------------

  // Small noisy blocks are coded by the model and their symbol streams
  // replayed through the probe until a termination carries into 0xFE. The
  // terminate-all styles give a FLUSH after every pass and so find one sooner.
  function lane_tb_case carry_case();
    lane_tb_probe probe;
    lane_tb_case  item;
    byte unsigned replayed[$];
    int           styles  [3] = '{0, 1 << STYLE_TERMALL, (1 << STYLE_TERMALL) | (1 << STYLE_RESET)};
    probe = new();
    for (int attempt = 0; attempt < carry_tries; attempt++) begin
      made = 0;
      item = make(
          rng.range(
              1, 8
          ),
          rng.range(
              1, 8
          ),
          rng.range(
              2, 10
          ),
          rng.below(
              4
          ),
          KindNoise,
          styles[attempt%3],
          0
      );
      probe.replay(item.expected.syms, replayed);
      if (probe.carry_events == 0) continue;
      if (replayed.size() != item.expected.data.size()) continue;
      item.kind = $sformatf("carry into 0xFF at termination, found after %0d blocks", attempt + 1);
      return item;
    end
    return null;
  endfunction

endclass
