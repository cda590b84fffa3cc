// =============================================================================
// hd_model_tile.sv
// Tile geometry, transforms, block coding and packets
// =============================================================================

class hd_model_band;
  int comp;
  int res;
  int band;
  int nb;
  int order;
  longint x0;
  longint y0;
  longint x1;
  longint y1;
  int xcb;
  int ycb;
  int eps;
  int mant;
  int mb;
  int log_weight;
  int data[];
  longint grid_x0;
  longint grid_y0;
  int cols;
  int rows;
  int first_block;

  function int width();
    return (x1 > x0 && y1 > y0) ? int'(x1 - x0) : 0;
  endfunction

  function int height();
    return (x1 > x0 && y1 > y0) ? int'(y1 - y0) : 0;
  endfunction
endclass

class hd_model_precinct;
  int              comp;
  int              res;
  int              index;
  int              bands;
  hd_model_band    band       [3];
  int              cols       [3];
  int              rows       [3];
  int              blocks     [3] [$];
  hd_model_tagtree inclusion  [3];
  hd_model_tagtree zero_planes[3];
endclass

class hd_model_packet;
  int           layer;
  int           res;
  int           comp;
  int           precinct;
  int           nsop;
  byte unsigned header           [$];
  byte unsigned body             [$];
  int           body_block       [$];
  int           body_offset      [$];
  int           body_length      [$];
endclass

class hd_model_tile;

  hd_model_job       job;
  hd_model_mem       mem;
  hd_model_coder     coder;
  bit                keep_symbols;

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------

  int                levels_max;
  longint            res_x0            [ COMPS_MAX] [6];
  longint            res_y0            [ COMPS_MAX] [6];
  longint            res_x1            [ COMPS_MAX] [6];
  longint            res_y1            [ COMPS_MAX] [6];
  int                prec_cols         [ COMPS_MAX] [6];
  int                prec_rows         [ COMPS_MAX] [6];
  hd_model_band      bands             [ COMPS_MAX] [$];
  hd_model_block     blocks            [         $];
  hd_model_precinct  precincts         [ COMPS_MAX] [6] [$];
  longint unsigned   tag_nodes;

  // ---------------------------------------------------------------------------
  // Slot layout
  // ---------------------------------------------------------------------------

  int                plane_max;
  longint unsigned   coef_entry;
  longint unsigned   code_entry;
  longint unsigned   table_entry;
  longint unsigned   slot_bytes;

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------

  bit                coef_overflow;
  bit                budget_impossible;
  longint unsigned   lossless_bytes    [LAYERS_MAX];
  longint unsigned   effective_budget  [LAYERS_MAX];
  longint unsigned   empty_total       [LAYERS_MAX];
  fill_case_e        fill_case         [LAYERS_MAX];
  string             fill_note         [LAYERS_MAX];
  fill_case_e        fill_row          [LAYERS_MAX];
  int                thresholds        [LAYERS_MAX];
  hd_model_packet    packets           [         $];
  hd_model_packet    packet_pool       [         $];
  hd_model_bitwriter header_bits;
  int                tile_parts;

  // Budget bytes of the first tile-part's header, set by the caller
  longint unsigned   first_part_header;
  int                part_first        [         $];

  // Cleared to compare a rate stage that has no fill steps yet
  bit                fill_steps;

  // Set to check every fill step 1 bound against an exact dry run
  bit                check_bounds;

  // Set to put every layer above its budget in a case of the fill table,
  // those at or above 97% too (fill_row), at the cost of a dry run a block
  bit                classify_every;

  // ---------------------------------------------------------------------------
  // Rate allocation state and counts
  // ---------------------------------------------------------------------------

  localparam int     RECORDS_MAX    = 4096;
  localparam int     CUT_TRIALS_MAX = 4;

  bit                layer_impossible  [LAYERS_MAX];
  int                fill1_moves       [LAYERS_MAX];
  int                fill1_rounds      [LAYERS_MAX];
  bit                fill1_fallback    [LAYERS_MAX];
  int                fill2_cut         [LAYERS_MAX];
  int                fill2_count       [LAYERS_MAX];
  bit                fill2_cut_tried   [LAYERS_MAX];
  bit                fill2_rest        [LAYERS_MAX];
  int                fill2_cut_trials  [LAYERS_MAX];
  longint unsigned   fill2_cut_totals  [LAYERS_MAX][$];
  int                fill2_trials      [LAYERS_MAX];
  int                fill2_whole       [LAYERS_MAX];
  int                records_made      [LAYERS_MAX];
  int                fill1_fallbacks;
  int                bound_increments;
  int                canonical         [         $];
  hd_model_precinct  block_precinct    [];
  int                block_band        [];
  int                block_packet      [];
  int                packet_count;
  int                sent_passes       [];
  int                sent_bytes        [];
  int                sent_lblock       [];
  bit                moved             [];

  function new(hd_model_job job_in, hd_model_mem mem_in, hd_model_coder coder_in);
    job = job_in;
    mem = mem_in;
    coder = coder_in;
    keep_symbols = 0;
    fill_steps = 1;
    check_bounds = 0;
    classify_every = 0;
    header_bits = new();
  endfunction

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------

  function void build_geometry();
    hd_model_comp_cfg cfg;
    hd_model_band     b;
    hd_model_block    blk;
    int               n;
    int               shift;
    int               xo;
    int               yo;

    levels_max = 0;
    blocks.delete();
    plane_max = 0;
    for (int c = 0; c < job.ncomp; c++) begin
      cfg = job.comp[c];
      n   = cfg.levels;
      if (n > levels_max) levels_max = n;
      bands[c].delete();
      for (int r = 0; r <= n; r++) begin
        shift = n - r;
        res_x0[c][r] = ceil_div_pow2(job.tx0, shift);
        res_y0[c][r] = ceil_div_pow2(job.ty0, shift);
        res_x1[c][r] = ceil_div_pow2(job.tx1, shift);
        res_y1[c][r] = ceil_div_pow2(job.ty1, shift);
        prec_cols[c][r] = cells(res_x0[c][r], res_x1[c][r], cfg.ppx[r]);
        prec_rows[c][r] = cells(res_y0[c][r], res_y1[c][r], cfg.ppy[r]);
        if (prec_rows[c][r] == 0) prec_cols[c][r] = 0;
        if (prec_cols[c][r] == 0) prec_rows[c][r] = 0;

        for (int band = (r == 0) ? 0 : 1; band <= ((r == 0) ? 0 : 3); band++) begin
          b = new();
          b.comp = c;
          b.res = r;
          b.band = band;
          b.nb = (r == 0) ? n : n - r + 1;
          b.order = (r == 0) ? 0 : 3 * (r - 1) + band;
          xo = (band == 1 || band == 3) ? (1 << b.nb) / 2 : 0;
          yo = (band == 2 || band == 3) ? (1 << b.nb) / 2 : 0;
          b.x0 = ceil_div_pow2(job.tx0 - xo, b.nb);
          b.y0 = ceil_div_pow2(job.ty0 - yo, b.nb);
          b.x1 = ceil_div_pow2(job.tx1 - xo, b.nb);
          b.y1 = ceil_div_pow2(job.ty1 - yo, b.nb);
          b.xcb = min_int(cfg.xcb, (r == 0) ? cfg.ppx[r] : cfg.ppx[r] - 1);
          b.ycb = min_int(cfg.ycb, (r == 0) ? cfg.ppy[r] : cfg.ppy[r] - 1);
          set_quantizer(c, b);
          if (b.mb + cfg.roi_shift > plane_max) plane_max = b.mb + cfg.roi_shift;

          // block grid, raster order
          b.grid_x0 = floor_div_pow2(b.x0, b.xcb);
          b.grid_y0 = floor_div_pow2(b.y0, b.ycb);
          b.cols = cells(b.x0, b.x1, b.xcb);
          b.rows = cells(b.y0, b.y1, b.ycb);
          if (b.cols == 0 || b.rows == 0) begin
            b.cols = 0;
            b.rows = 0;
          end
          b.first_block = blocks.size();
          for (int j = 0; j < b.rows; j++)
          for (int i = 0; i < b.cols; i++) begin
            blk = new();
            blk.index = blocks.size();
            blk.comp = c;
            blk.res = r;
            blk.band = band;
            blk.nb = b.nb;
            blk.x0 = max_long((b.grid_x0 + i) << b.xcb, b.x0);
            blk.y0 = max_long((b.grid_y0 + j) << b.ycb, b.y0);
            blk.width = int'(min_long((b.grid_x0 + i + 1) << b.xcb, b.x1) - blk.x0);
            blk.height = int'(min_long((b.grid_y0 + j + 1) << b.ycb, b.y1) - blk.y0);
            blk.xcb = b.xcb;
            blk.ycb = b.ycb;
            blk.mb = b.mb;
            blk.roi_shift = cfg.roi_shift;
            blk.style = cfg.style;
            blk.irreversible = cfg.irreversible;
            blk.log_weight = b.log_weight;
            blocks.push_back(blk);
          end
          bands[c].push_back(b);
        end
      end
    end
  endfunction

  // Exponent, mantissa, magnitude bits and log weight of a band
  function void set_quantizer(int c, hd_model_band b);
    hd_model_comp_cfg cfg;
    int               extra;
    cfg = job.comp[c];
    if (!cfg.irreversible) begin
      extra = (job.mct && c >= 1 && c <= 2) ? 1 : 0;
      b.eps = cfg.precision + extra + ((b.band == 0) ? 0 : (b.band == 3) ? 2 : 1);
      b.mant = 0;
      b.log_weight = hd_model_tables::wl53[b.nb][b.band];
    end else begin
      b.eps = cfg.step_exp[b.order];
      b.mant = cfg.step_mant[b.order];
      b.log_weight = hd_model_tables::wl97[b.nb][b.band] +
          2 * (256 * (cfg.precision - b.eps) + hd_model_tables::lt[b.mant >> 3]);
    end
    b.mb = cfg.guard + b.eps - 1;
  endfunction

  // Precincts of every resolution and the blocks each holds per band
  function void build_precincts();
    hd_model_comp_cfg cfg;
    hd_model_precinct prc;
    hd_model_band     b;
    longint           px0;
    longint           py0;
    int               size_x;
    int               size_y;
    longint           rx0;
    longint           ry0;
    longint           rx1;
    longint           ry1;
    int               bi;
    tag_nodes = 0;
    for (int c = 0; c < job.ncomp; c++) begin
      cfg = job.comp[c];
      for (int r = 0; r <= cfg.levels; r++) begin
        precincts[c][r].delete();
        for (int j = 0; j < prec_rows[c][r]; j++)
        for (int i = 0; i < prec_cols[c][r]; i++) begin
          prc = new();
          prc.comp = c;
          prc.res = r;
          prc.index = j * prec_cols[c][r] + i;
          prc.bands = 0;
          size_x = (r == 0) ? cfg.ppx[r] : cfg.ppx[r] - 1;
          size_y = (r == 0) ? cfg.ppy[r] : cfg.ppy[r] - 1;
          px0 = floor_div_pow2(res_x0[c][r], cfg.ppx[r]) + i;
          py0 = floor_div_pow2(res_y0[c][r], cfg.ppy[r]) + j;
          foreach (bands[c][k]) begin
            b = bands[c][k];
            if (b.res != r) continue;
            prc.band[prc.bands] = b;
            rx0 = max_long(px0 << size_x, b.x0);
            ry0 = max_long(py0 << size_y, b.y0);
            rx1 = min_long((px0 + 1) << size_x, b.x1);
            ry1 = min_long((py0 + 1) << size_y, b.y1);
            prc.cols[prc.bands] = 0;
            prc.rows[prc.bands] = 0;
            if (rx1 > rx0 && ry1 > ry0) begin
              prc.cols[prc.bands] = cells(rx0, rx1, b.xcb);
              prc.rows[prc.bands] = cells(ry0, ry1, b.ycb);
              for (int y = 0; y < prc.rows[prc.bands]; y++)
              for (int x = 0; x < prc.cols[prc.bands]; x++) begin
                bi = int'((floor_div_pow2(ry0, b.ycb) + y - b.grid_y0) * b.cols +
                          floor_div_pow2(rx0, b.xcb) + x - b.grid_x0);
                prc.blocks[prc.bands].push_back(b.first_block + bi);
              end
              prc.inclusion[prc.bands]   = new(prc.cols[prc.bands], prc.rows[prc.bands]);
              prc.zero_planes[prc.bands] = new(prc.cols[prc.bands], prc.rows[prc.bands]);
              tag_nodes += prc.inclusion[prc.bands].nodes;
            end
            prc.bands++;
          end
          precincts[c][r].push_back(prc);
        end
      end
    end
  endfunction

  // Band exponents and mantissas in QCD order, without bounds or blocks, for
  // writing markers from a descriptor whose geometry is never coded
  function void build_quantizers();
    hd_model_band b;
    for (int c = 0; c < job.ncomp; c++) begin
      bands[c].delete();
      for (int r = 0; r <= job.comp[c].levels; r++)
      for (int band = (r == 0) ? 0 : 1; band <= ((r == 0) ? 0 : 3); band++) begin
        b = new();
        b.comp = c;
        b.res = r;
        b.band = band;
        b.nb = (r == 0) ? job.comp[c].levels : job.comp[c].levels - r + 1;
        b.order = (r == 0) ? 0 : 3 * (r - 1) + band;
        set_quantizer(c, b);
        bands[c].push_back(b);
      end
    end
  endfunction

  function void build_layout();
    int              xcb_max;
    int              ycb_max;
    longint unsigned n;
    longint unsigned p;
    xcb_max = 0;
    ycb_max = 0;
    for (int c = 0; c < job.ncomp; c++) begin
      xcb_max = max_int(xcb_max, job.comp[c].xcb);
      ycb_max = max_int(ycb_max, job.comp[c].ycb);
    end
    n = longint'(1) << (xcb_max + ycb_max);
    p = plane_max;
    coef_entry = 4 * n;
    code_entry = 16 * ceil_div_u(n * (p + 2) * 9 / 64 + 8 * (3 * p - 2) + 32, 16);
    table_entry = 16 + 16 * ceil_div_u(3 * p - 2, 2);
    slot_bytes = blocks.size() * (coef_entry + code_entry + table_entry);
    foreach (blocks[k]) blocks[k].code_area = int'(code_entry);
  endfunction

  // ---------------------------------------------------------------------------
  // Input, component transform and wavelet transform
  // ---------------------------------------------------------------------------

  function int read_sample(int c, longint x, longint y);
    hd_model_comp_cfg        cfg;
    int unsigned             addr;
    logic             [15:0] raw;
    int                      value;
    cfg   = job.comp[c];
    addr  = 32'(longint'(cfg.base) + (y - longint'(job.yosiz)) * longint'(cfg.stride) +
                2 * (x - longint'(job.xosiz)));
    raw   = mem.read16(addr);
    value = int'(raw & ((32'd1 << cfg.precision) - 1));
    if (cfg.is_signed) begin
      if (value >= (1 << (cfg.precision - 1))) value -= (1 << cfg.precision);
    end else begin
      value -= (1 << (cfg.precision - 1));
    end
    return value;
  endfunction

  // Samples of every component after level shift and the component transform
  function void load(ref int planes[COMPS_MAX][]);
    int width;
    int height;
    int r;
    int g;
    int b;
    width  = int'(job.tx1 - job.tx0);
    height = int'(job.ty1 - job.ty0);
    for (int c = 0; c < job.ncomp; c++) begin
      planes[c] = new[width * height];
      for (int y = 0; y < height; y++)
      for (int x = 0; x < width; x++)
      planes[c][y*width+x] = read_sample(c, job.tx0 + x, job.ty0 + y);
    end
    for (int c = 0; c < job.ncomp; c++) begin
      if (job.mct && c < 3) continue;
      if (job.comp[c].irreversible) foreach (planes[c][i]) planes[c][i] = planes[c][i] <<< 13;
    end
    if (!job.mct) return;
    for (int i = 0; i < width * height; i++) begin
      r = planes[0][i];
      g = planes[1][i];
      b = planes[2][i];
      if (!job.comp[0].irreversible) begin
        planes[0][i] = (r + 2 * g + b) >>> 2;
        planes[1][i] = b - g;
        planes[2][i] = r - g;
      end else begin
        planes[0][i] = ict_row(5016388, 9848226, 1912603, r, g, b);
        planes[1][i] = ict_row(-2831155, -5557621, 8388608, r, g, b);
        planes[2][i] = ict_row(8388608, -7024453, -1364155, r, g, b);
      end
    end
  endfunction

  // One ICT output from Q24 constants, with 13 fraction bits
  static function int ict_row(longint c_r, longint c_g, longint c_b, int r, int g, int b);
    return int'((c_r * r + c_g * g + c_b * b + 1024) >>> 11);
  endfunction

  static function int mirror(int k, int n);
    if (k < 0) return -k;
    if (k >= n) return 2 * (n - 1) - k;
    return k;
  endfunction

  static function void lift53(ref int x[], input int start, input int n);
    if (n == 1) begin
      if (start & 1) x[0] = 2 * x[0];
      return;
    end
    for (int k = 0; k < n; k++)
    if (((start + k) & 1) == 1) x[k] = x[k] - ((x[mirror(k-1, n)] + x[mirror(k+1, n)]) >>> 1);
    for (int k = 0; k < n; k++)
    if (((start + k) & 1) == 0) x[k] = x[k] + ((x[mirror(k-1, n)] + x[mirror(k+1, n)] + 2) >>> 2);
  endfunction

  static function void lift_step97(ref int x[], input int start, input int n, input int parity,
                                   input longint weight);
    longint sum;
    for (int k = 0; k < n; k++)
    if (((start + k) & 1) == parity) begin
      sum  = longint'(x[mirror(k-1, n)]) + longint'(x[mirror(k+1, n)]);
      x[k] = x[k] + int'((weight * sum + (longint'(1) << 28)) >>> 29);
    end
  endfunction

  static function int scale97(longint weight, int value);
    return int'((weight * value + (longint'(1) << 28)) >>> 29);
  endfunction

  static function void lift97(ref int x[], input int start, input int n);
    if (n == 1) return;
    lift_step97(x, start, n, 1, -851549391);
    lift_step97(x, start, n, 0, -28443485);
    lift_step97(x, start, n, 1, 474009274);
    lift_step97(x, start, n, 0, 238105928);
    for (int k = 0; k < n; k++) begin
      if (((start + k) & 1) == 0) x[k] = scale97(436418642, x[k]);
      else x[k] = scale97(330222347, x[k]);
    end
  endfunction

  // All levels of one component, leaving each band's coefficients in place
  function void transform(int c, ref int plane[]);
    hd_model_comp_cfg cfg;
    int               cur    [];
    int               line   [];
    longint           u0;
    longint           u1;
    longint           v0;
    longint           v1;
    int               width;
    int               height;
    int               r;
    hd_model_band     b;
    cfg = job.comp[c];
    cur = plane;
    for (int level = 1; level <= cfg.levels; level++) begin
      r = cfg.levels - level + 1;
      u0 = res_x0[c][r];
      u1 = res_x1[c][r];
      v0 = res_y0[c][r];
      v1 = res_y1[c][r];
      width = int'(u1 - u0);
      height = int'(v1 - v0);
      if (width > 0 && height > 0) begin
        line = new[height];
        for (int x = 0; x < width; x++) begin
          for (int y = 0; y < height; y++) line[y] = cur[y*width+x];
          if (cfg.irreversible) lift97(line, v0, height);
          else lift53(line, v0, height);
          for (int y = 0; y < height; y++) cur[y*width+x] = line[y];
        end
        line = new[width];
        for (int y = 0; y < height; y++) begin
          for (int x = 0; x < width; x++) line[x] = cur[y*width+x];
          if (cfg.irreversible) lift97(line, u0, width);
          else lift53(line, u0, width);
          for (int x = 0; x < width; x++) cur[y*width+x] = line[x];
        end
      end
      foreach (bands[c][k]) begin
        b = bands[c][k];
        if (b.res == r) split(cur, u0, v0, width, height, b, (b.band & 1), (b.band >> 1));
      end
      split(cur, u0, v0, width, height, null, 0, 0);
    end
    foreach (bands[c][k]) if (bands[c][k].res == 0) bands[c][k].data = cur;
  endfunction

  // Picks samples of one parity pair into a band, or into cur for the LL
  function void split(ref int cur[], input int u0, input int v0, input int width, input int height,
                      input hd_model_band b, input int px, input int py);
    int out[];
    int count;
    count = 0;
    out   = new[width * height];
    for (int y = 0; y < height; y++)
    if (((v0 + y) & 1) == py)
      for (int x = 0; x < width; x++)
      if (((u0 + x) & 1) == px) begin
        out[count] = cur[y*width+x];
        count++;
      end
    out = new[count] (out);
    if (b != null) begin
      if (count != b.width() * b.height()) $fatal(1, "model band size mismatch");
      b.data = out;
    end else begin
      cur = out;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Quantization and region of interest
  // ---------------------------------------------------------------------------

  function bit in_roi(hd_model_band b, longint x, longint y);
    int margin;
    int xo;
    int yo;
    if (job.comp[b.comp].roi_shift == 0) return 0;
    margin = job.comp[b.comp].irreversible ? 2 : 1;
    xo = (b.band == 1 || b.band == 3) ? (1 << b.nb) / 2 : 0;
    yo = (b.band == 2 || b.band == 3) ? (1 << b.nb) / 2 : 0;
    for (int k = 0; k < ROI_RECTS; k++) begin
      if (!job.roi_enable[k]) continue;
      if (x < max_long(floor_div_pow2(job.tx0 + job.roi_x0[k] - xo, b.nb) - margin, b.x0)) continue;
      if (x >= min_long(ceil_div_pow2(job.tx0 + job.roi_x1[k] - xo, b.nb) + margin, b.x1)) continue;
      if (y < max_long(floor_div_pow2(job.ty0 + job.roi_y0[k] - yo, b.nb) - margin, b.y0)) continue;
      if (y >= min_long(ceil_div_pow2(job.ty0 + job.roi_y1[k] - yo, b.nb) + margin, b.y1)) continue;
      return 1;
    end
    return 0;
  endfunction


  function logic [31:0] quantize_one(hd_model_band b, int value);
    hd_model_comp_cfg        cfg;
    longint unsigned         magnitude;
    longint unsigned         recip;
    int                      shift;
    logic             [31:0] word;
    cfg = job.comp[b.comp];
    magnitude = (value < 0) ? longint'(-longint'(value)) : longint'(value);
    if (cfg.irreversible) begin
      recip = (longint'(1) << 36) / (2048 + b.mant);
      shift = 38 + cfg.precision - b.eps;
      magnitude = (shift >= 0) ? (magnitude * recip) >> shift : (magnitude * recip) << (-shift);
    end
    if (magnitude >= (longint'(1) << b.mb)) coef_overflow = 1;
    word = '0;
    word[MAG_W-1:0] = MAG_W'(magnitude);
    word[COEF_SIGN_BIT] = (value < 0) && (magnitude != 0);
    return word;
  endfunction

  function void quantize();
    hd_model_band  b;
    hd_model_block blk;
    longint        bx;
    longint        by;
    int            index;
    coef_overflow = 0;
    foreach (blocks[k]) begin
      blk = blocks[k];
      b = band_of(blk);
      blk.words = new[blk.width * blk.height];
      for (int y = 0; y < blk.height; y++)
      for (int x = 0; x < blk.width; x++) begin
        bx = blk.x0 + x;
        by = blk.y0 + y;
        index = (by - b.y0) * b.width() + bx - b.x0;
        blk.words[y*blk.width+x] = quantize_one(b, b.data[index]);
        blk.words[y*blk.width+x][COEF_ROI_BIT] = in_roi(b, bx, by);
      end
    end
  endfunction

  function hd_model_band band_of(hd_model_block blk);
    foreach (bands[blk.comp][k])
    if (bands[blk.comp][k].res == blk.res && bands[blk.comp][k].band == blk.band)
      return bands[blk.comp][k];
    return null;
  endfunction

  // ---------------------------------------------------------------------------
  // Block coding
  // ---------------------------------------------------------------------------

  function bit area_overflow();
    foreach (blocks[k]) if (blocks[k].area_overflow) return 1;
    return 0;
  endfunction

  function void code_blocks();
    foreach (blocks[k]) coder.code_block(blocks[k], keep_symbols);
  endfunction

  // ---------------------------------------------------------------------------
  // Layers
  // ---------------------------------------------------------------------------

  function void allocate();
    int last_budget;
    last_budget = -1;
    budget_impossible = 0;
    fill1_fallbacks = 0;
    bound_increments = 0;
    for (int l = 0; l < job.layers; l++) if (job.budget[l] != 0) last_budget = l;
    foreach (blocks[k])
    for (int l = 0; l < LAYERS_MAX; l++) begin
      blocks[k].layer_end[l]   = blocks[k].passes;
      blocks[k].layer_bytes[l] = -1;
    end
    for (int l = 0; l < job.layers; l++) thresholds[l] = 0;
    for (int l = 0; l < LAYERS_MAX; l++) begin
      lossless_bytes[l]   = 0;
      effective_budget[l] = 0;
      empty_total[l]      = 0;
      layer_impossible[l] = 0;
      fill_case[l]        = FILL_REACHED;
      fill_note[l]        = "";
      fill_row[l]         = FILL_REACHED;
      fill1_moves[l]      = 0;
      fill1_rounds[l]     = 0;
      fill1_fallback[l]   = 0;
      fill2_cut[l]        = -1;
      fill2_count[l]      = 0;
      fill2_cut_tried[l]  = 0;
      fill2_rest[l]       = 0;
      fill2_cut_trials[l] = 0;
      fill2_cut_totals[l].delete();
      fill2_trials[l]     = 0;
      fill2_whole[l]      = 0;
      records_made[l]     = 0;
    end
    if (last_budget >= 0) allocate_budgets(last_budget);
  endfunction

  // Budgeted layers are filled by bisection over the slope threshold
  function void allocate_budgets(int last_budget);
    longint unsigned effective;
    longint unsigned empty_bytes;
    longint unsigned room;
    longint unsigned total;
    int              lo;
    int              hi;
    int              mid;
    int              previous;
    int              records;

    foreach (blocks[k]) for (int l = 0; l < LAYERS_MAX; l++) blocks[k].layer_end[l] = 0;
    canonical_blocks(canonical);
    moved = new[blocks.size()];
    previous = 65536;
    records = 0;
    for (int l = 0; l < job.layers; l++) begin
      if (l > last_budget) begin
        foreach (blocks[k]) blocks[k].layer_end[l] = blocks[k].passes;
        continue;
      end

      // lossless size, with every remaining pass in this layer
      set_threshold_points(l, 0);
      foreach (blocks[k]) blocks[k].layer_end[l] = blocks[k].passes;
      lossless_bytes[l] = tile_total(l);

      // effective budget
      effective   = (job.budget[l] != 0) ? job.budget[l] : 64'hFFFF_FFFF_FFFF;
      empty_bytes = 0;
      for (int k2 = l + 1; k2 <= last_budget; k2++) begin
        empty_bytes += empty_packet_bytes();
        if (job.tp_split && job.prog == PROG_LRCP) empty_bytes += 14;
        room = (job.budget[k2] > empty_bytes) ? job.budget[k2] - empty_bytes : 0;
        if (job.budget[k2] != 0 && room < effective) effective = room;
      end
      effective_budget[l] = effective;

      // base: no new contribution; an impossible layer keeps the state
      // that a layer without contribution leaves
      set_threshold_points(l, 65536);
      empty_total[l] = tile_total(l);
      if (empty_total[l] > effective) begin
        budget_impossible   = 1;
        layer_impossible[l] = 1;
        thresholds[l]       = previous;
        continue;
      end

      // bisection
      lo = 0;
      hi = previous;
      for (int it = 0; it < 16; it++) begin
        mid = (lo + hi) >> 1;
        set_threshold_points(l, mid);
        if (tile_total(l) <= effective) hi = mid;
        else lo = mid;
      end
      thresholds[l] = hi;
      previous = hi;
      set_threshold_points(l, hi);
      if (!fill_steps) continue;

      layer_start(l);
      total = tile_total(l);
      foreach (blocks[k]) moved[k] = 0;
      fill_step1(l, effective, records, total);
      if (records <= RECORDS_MAX - 16 && total < effective) fill_step2(l, effective, total);
      foreach (blocks[k]) records_made[l] += moved[k];
      records += records_made[l];
      classify_fill(l, effective, l == job.layers - 1);
      fill_row[l] = fill_case[l];
      if (fill_case[l] != FILL_REACHED && tile_total(l) * 100 >= job.budget[l] * 97)
        fill_case[l] = FILL_REACHED;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Fill steps
  // ---------------------------------------------------------------------------

  // Sent passes, bytes and Lblock of every block before layer l
  function void layer_start(int l);
    packetize(l);
    sent_passes = new[blocks.size()];
    sent_bytes  = new[blocks.size()];
    sent_lblock = new[blocks.size()];
    foreach (blocks[k]) begin
      sent_passes[k] = blocks[k].passes_sent;
      sent_bytes[k]  = blocks[k].bytes_sent;
      sent_lblock[k] = blocks[k].lblock;
    end
  endfunction

  // Own header bits of block k at point (p, e): pass count, Lblock increase
  // and one length per codeword segment, against its state before the layer
  function int own_bits(int k, int p, int e);
    hd_model_block blk;
    int            start;
    int            count;
    int            raise;
    int            need;
    int            sizes  [$];
    int            lengths[$];
    int            bits;
    blk = blocks[k];
    if (p == sent_passes[k]) return 0;
    start = sent_bytes[k];
    count = 0;
    for (int q = sent_passes[k]; q < p; q++) begin
      count++;
      if (q == p - 1) begin
        sizes.push_back(count);
        lengths.push_back(e - start);
      end else if (blk.term[q]) begin
        sizes.push_back(count);
        lengths.push_back(blk.length_at(q + 1) - start);
        start = blk.length_at(q + 1);
        count = 0;
      end
    end
    raise = 0;
    foreach (lengths[i]) begin
      need = floor_log2(lengths[i]) + 1 - floor_log2(sizes[i]) - sent_lblock[k];
      if (need > raise) raise = need;
    end
    bits = pass_count_bits(p - sent_passes[k]) + raise + 1;
    foreach (sizes[i]) bits += sent_lblock[k] + raise + floor_log2(sizes[i]);
    return bits;
  endfunction

  static function int pass_count_bits(int count);
    if (count == 1) return 1;
    if (count == 2) return 2;
    if (count <= 5) return 4;
    if (count <= 36) return 9;
    return 16;
  endfunction

  // Rounds of one marking sweep and one exact check each, while a round
  // moves a block and keeps its choices, up to eight rounds and until the
  // gap is at most 1/32 of the effective budget
  function void fill_step1(int l, longint unsigned effective, int records,
                           ref longint unsigned total);
    int moves;
    moves = 0;
    for (int round = 0; round < 8; round++) begin
      if (!fill_round(l, effective, records, moves, total)) break;
      if (effective - total <= effective / 32) break;
    end
  endfunction

  // One marking sweep in canonical order from the points in force. A
  // candidate takes its next hull point when the last exact total and the
  // byte bounds of the moves accepted so far in the round, its own
  // included, fit; then one exact check, and the round is undone if it
  // fails. Returns whether the round kept a move.
  function bit fill_round(int l, longint unsigned effective, int records, ref int moves,
                          ref longint unsigned total);
    hd_model_precinct prc;
    hd_model_block    blk;
    int               packet;
    longint unsigned  bounds;
    longint unsigned  exact;
    longint unsigned  previous_exact;
    int               header_max;
    int               sop_eph;
    int               point;
    int               end_byte;
    int               next;
    int               bits;
    int               bound;
    int               levels;
    int               accepted;
    int               saved_end  [$];
    int               saved_bytes[$];
    bit               open       [];
    bit               entered    [];

    // largest header of the layer at the last exact total
    sop_eph = (job.sop ? 6 : 0) + (job.eph ? 2 : 0);
    header_max = 0;
    foreach (packets[i])
    if (packets[i].layer == l && packets[i].header.size() - sop_eph > header_max)
      header_max = packets[i].header.size() - sop_eph;

    foreach (blocks[k]) begin
      saved_end.push_back(blocks[k].layer_end[l]);
      saved_bytes.push_back(blocks[k].layer_bytes[l]);
    end
    open = new[packet_count];
    entered = new[packet_count];
    bounds = 0;
    previous_exact = total;
    accepted = 0;
    foreach (canonical[i]) begin
      blk = blocks[canonical[i]];
      prc = block_precinct[blk.index];
      packet = block_packet[blk.index];
      point = blk.layer_end[l];
      end_byte = blk.contribution_end(l);
      if (point > sent_passes[blk.index]) open[packet] = 1;
      next = next_hull(blk, point);
      if (next < 0) continue;

      // byte bound of the move
      levels = prc.inclusion[block_band[blk.index]].width.size();
      bits = own_bits(blk.index, next, blk.length_at(next)) - own_bits(blk.index, point, end_byte);
      if (sent_passes[blk.index] == 0 && point == 0)
        bits += 4 * (levels - 1) + blk.zero_planes + levels;
      if (!open[packet]) bits += 1 + packet_blocks(prc) * (l + 1);
      bound = blk.length_at(next) - end_byte + ((9 * bits + 63) >>> 6);
      if (!entered[packet]) bound += (header_max + 7) / 8 + 1;

      // the spec's bound against the exact total of the same moves
      if (check_bounds) begin
        blk.layer_end[l]   = next;
        blk.layer_bytes[l] = -1;
        exact = tile_total(l);
        if (longint'(exact) - longint'(total) > longint'(bounds) + bound)
          $fatal(1, $sformatf(
                 "fill step 1, layer %0d, block %0d: bound %0d with %0d accepted before it, exact growth %0d",
                 l, blk.index, bound, bounds, longint'(exact) - longint'(total)));
        if (longint'(exact) - longint'(previous_exact) > bound) bound_increments++;
        blk.layer_end[l]   = point;
        blk.layer_bytes[l] = saved_bytes[blk.index];
      end

      if (total + bounds + bound > effective || records + moves + 1 > RECORDS_MAX - 16) continue;
      bounds += bound;
      accepted++;
      moves++;
      open[packet] = 1;
      entered[packet] = 1;
      blk.layer_end[l] = next;
      blk.layer_bytes[l] = -1;
      if (check_bounds) previous_exact = exact;
    end
    if (accepted == 0) return 0;

    // exact check, with the round's start as the fall-back
    exact = tile_total(l);
    if (exact <= effective) begin
      total = exact;
      fill1_moves[l] += accepted;
      fill1_rounds[l]++;
      foreach (blocks[k]) if (blocks[k].layer_end[l] != saved_end[k]) moved[k] = 1;
      return 1;
    end
    fill1_fallback[l] = 1;
    fill1_fallbacks++;
    moves -= accepted;
    foreach (blocks[k]) begin
      blocks[k].layer_end[l]   = saved_end[k];
      blocks[k].layer_bytes[l] = saved_bytes[k];
    end
    void'(tile_total(l));
    return 0;
  endfunction

  // The first block whose next pass can be cut and covers the gap is cut in
  // up to four trials. Otherwise, or when the cut keeps nothing, whole
  // passes are tried in canonical order, a block again after each kept
  // pass, and a cuttable pass longer than the gap left is cut as the cut
  // block is, up to sixteen trials in this walk.
  function void fill_step2(int l, longint unsigned effective, ref longint unsigned total);
    hd_model_block   blk;
    longint unsigned gap;
    longint unsigned exact;
    int              cut;
    int              point;
    int              saved_bytes;
    int              next_length;
    int              walk_trials;
    int              cut_trials;
    bit              last_layer;

    gap = effective - total;
    last_layer = l == job.layers - 1;
    cut = -1;
    foreach (canonical[i]) begin
      blk = blocks[canonical[i]];
      point = blk.layer_end[l];
      if (point >= blk.passes) continue;
      next_length = blk.length_at(point + 1) - blk.contribution_end(l);
      if ((!blk.term[point] || last_layer) && next_length >= gap) begin
        cut = blk.index;
        break;
      end
    end
    fill2_cut[l] = cut;
    cut_trials = 0;
    if (cut >= 0 && cut_block(l, effective, blocks[cut], total, cut_trials, CUT_TRIALS_MAX)) return;

    walk_trials = 0;
    foreach (canonical[i]) begin
      blk = blocks[canonical[i]];
      if (blk.index == cut) continue;
      forever begin
        point = blk.layer_end[l];
        fill2_whole[l] = walk_trials;
        if (point >= blk.passes || walk_trials == 16) break;
        if (blk.length_at(point + 1) - blk.contribution_end(l) > effective - total) begin
          if ((!blk.term[point] || last_layer) &&
              cut_block(l, effective, blk, total, walk_trials, 16)) begin
            fill2_whole[l] = walk_trials;
            return;
          end
          break;
        end
        saved_bytes = blk.layer_bytes[l];
        blk.layer_end[l]   = point + 1;
        blk.layer_bytes[l] = -1;
        fill2_trials[l]++;
        walk_trials++;
        exact = tile_total(l);
        if (exact > effective) begin
          blk.layer_end[l]   = point;
          blk.layer_bytes[l] = saved_bytes;
          break;
        end
        total = exact;
        moved[blk.index] = 1;
      end
      fill2_whole[l] = walk_trials;
      if (walk_trials == 16) break;
    end
  endfunction

  // Trial 1 with the whole next pass, then up to three trials, each count
  // stepped down by the larger of one byte and the last overshoot and one
  // byte more where it would end on 0xFF. A count that ends inside the rest
  // of a pass cut by an earlier layer gets no trial.
  function bit cut_block(int l, longint unsigned effective, hd_model_block blk,
                         ref longint unsigned total, ref int trials, input int limit);
    longint unsigned exact;
    longint          overshoot;
    int              point;
    int              saved_bytes;
    int              end_byte;
    int              count;
    int              cut_trials;

    point = blk.layer_end[l];
    saved_bytes = blk.layer_bytes[l];
    end_byte = blk.contribution_end(l);
    if (trials >= limit) return 0;

    // trial 1, whole pass
    count = blk.length_at(point + 1) - end_byte;
    blk.layer_end[l]   = point + 1;
    blk.layer_bytes[l] = -1;
    fill2_trials[l]++;
    trials++;
    cut_trials = 1;
    if (fill2_cut_trials[l] == 0) fill2_cut_trials[l] = 1;
    exact = tile_total(l);
    fill2_cut_totals[l].push_back(exact);
    if (exact <= effective) begin
      total = exact;
      moved[blk.index] = 1;
      return 1;
    end

    // trials 2 to 4, cut counts
    while (cut_trials < CUT_TRIALS_MAX) begin
      overshoot = longint'(exact - effective);
      if (overshoot < 1) overshoot = 1;
      count = int'(longint'(count) - overshoot);
      if (count > 0 && blk.data[end_byte+count-1] == 8'hFF) count--;
      if (blk.index == fill2_cut[l]) fill2_count[l] = count;
      if (count <= 0) break;
      if (end_byte + count <= blk.length_at(point)) begin
        fill2_rest[l] = 1;
        break;
      end
      if (trials >= limit) break;
      blk.layer_bytes[l] = end_byte + count;
      fill2_trials[l]++;
      trials++;
      cut_trials++;
      if (cut_trials > fill2_cut_trials[l]) fill2_cut_trials[l] = cut_trials;
      exact = tile_total(l);
      fill2_cut_totals[l].push_back(exact);
      fill2_cut_tried[l] = 1;
      if (exact <= effective) begin
        total = exact;
        moved[blk.index] = 1;
        return 1;
      end
    end

    blk.layer_end[l]   = point;
    blk.layer_bytes[l] = saved_bytes;
    return 0;
  endfunction

  static function int packet_blocks(hd_model_precinct prc);
    int count;
    count = 0;
    for (int b = 0; b < prc.bands; b++) count += prc.blocks[b].size();
    return count;
  endfunction

  // A layer below 97% of its budget, with a larger lossless size, is put in
  // a case of the fill table, and with classify_every a layer at or above
  // 97% as well. Unless a later budget leaves too little room or step 2
  // made its cut trial, every block with a pass left gets its smallest step
  // on its own (one byte more where its next pass may be cut, otherwise the
  // whole pass). When none fits, the header bits or the segment ends are
  // the cause; when one fits, only a step 2 without a cut block is a case of
  // the table. The state of the layer is restored afterwards.
  function void classify_fill(int l, longint unsigned effective, bit last_layer);
    longint unsigned budget;
    longint unsigned total;
    longint unsigned with_step;
    int              pass;
    int              start;
    int              count;
    int              saved_end;
    int              saved_bytes;
    bit              whole;
    int              order       [$];
    hd_model_block   blk;

    budget = job.budget[l];
    total  = tile_total(l);
    if (budget == 0 || lossless_bytes[l] <= budget) return;
    if (total * 100 >= budget * 97 && !classify_every) return;
    if (effective * 100 < budget * 97) begin
      fill_case[l] = FILL_LATER_BUDGET;
      fill_note[l] = $sformatf("effective budget %0d of %0d", effective, budget);
      return;
    end
    if (fill2_cut_tried[l]) begin
      fill_case[l] = FILL_CUT_COUNT;
      fill_note[l] = $sformatf("block %0d cut at %0d bytes with %0d bytes left", fill2_cut[l],
                               fill2_count[l], effective - total);
      return;
    end
    if (fill2_rest[l]) begin
      fill_case[l] = FILL_CUT_REST;
      fill_note[l] = "a cut count ends inside the rest of a pass cut by an earlier layer";
      return;
    end
    if (fill2_cut[l] >= 0 && fill2_count[l] <= 0) begin
      fill_case[l] = FILL_CUT_HEADER;
      fill_note[l] = $sformatf("block %0d's header growth takes the gap, count %0d",
                               fill2_cut[l], fill2_count[l]);
      return;
    end

    fill_case[l] = FILL_HEADER_BITS;
    fill_note[l] = $sformatf("no block's smallest step fits the %0d bytes left", effective - total);
    foreach (canonical[i]) begin
      blk = blocks[canonical[i]];
      pass = blk.layer_end[l];
      if (pass >= blk.passes || blk.layer_bytes[l] >= 0) continue;

      // smallest step of this block alone
      saved_end   = blk.layer_end[l];
      saved_bytes = blk.layer_bytes[l];
      start       = blk.contribution_end(l);
      whole       = blk.term[pass] && !last_layer;
      count       = 0;
      if (!whole)
        for (int c = 1; c < blk.length[pass] - start && count == 0; c++)
        if (blk.data[start+c-1] != 8'hFF) count = c;
      blk.layer_end[l]   = pass + 1;
      blk.layer_bytes[l] = (count > 0) ? start + count : -1;
      with_step = tile_total(l);
      blk.layer_end[l]   = saved_end;
      blk.layer_bytes[l] = saved_bytes;

      if (with_step <= effective) begin
        fill_case[l] = (fill2_cut[l] < 0 && fill2_whole[l] == 16) ? FILL_SIXTEEN : FILL_STEP_FITS;
        fill_note[l] = $sformatf(
            "block %0d takes %s of pass %0d with the total at %0d, within %0d; %s, %0d step 2 trials",
            blk.index,
            count > 0 ? $sformatf("%0d bytes", count) : "the whole",
            pass,
            with_step,
            effective,
            (fill2_cut[l] < 0) ? "no cut block" : $sformatf(
                "cut block %0d with count %0d", fill2_cut[l], fill2_count[l]),
            fill2_trials[l]
        );
        break;
      end
      if (whole && !blk.style[STYLE_TERMALL] && !blk.style[STYLE_BYPASS]) begin
        fill_case[l] = FILL_LAST_PASS;
        fill_note[l] = $sformatf(
            "block %0d has only its last pass %0d left, %0d bytes whole, before the last layer",
            blk.index,
            pass,
            with_step - total
        );
      end else if (whole && fill_case[l] == FILL_HEADER_BITS) begin
        fill_case[l] = FILL_TERMINATED;
        fill_note[l] = $sformatf("no block's smallest step fits the %0d bytes left, pass %0d of block %0d ends a segment",
                                 effective - total, pass, blk.index);
      end
    end
    void'(tile_total(l));
  endfunction

  // Every block sends every pass and every byte by the last layer
  function bit every_pass_sent();
    foreach (blocks[k]) begin
      if (blocks[k].passes == 0) continue;
      if (blocks[k].layer_end[job.layers-1] != blocks[k].passes) return 0;
      if (blocks[k].contribution_end(job.layers - 1) != blocks[k].final_length()) return 0;
    end
    return 1;
  endfunction

  function longint unsigned empty_packet_bytes();
    longint unsigned count;
    longint unsigned each;
    count = 0;
    for (int c = 0; c < job.ncomp; c++)
    for (int r = 0; r <= job.comp[c].levels; r++) count += precincts[c][r].size();
    each = 1 + (job.sop ? 6 : 0) + (job.eph ? 2 : 0);
    return count * each;
  endfunction

  // Blocks by component, resolution, precinct, then band by band in raster
  // order, which the fill steps follow whatever the progression, with the
  // precinct, band and packet number of each block
  function void canonical_blocks(ref int order[$]);
    hd_model_precinct prc;
    order.delete();
    block_precinct = new[blocks.size()];
    block_band = new[blocks.size()];
    block_packet = new[blocks.size()];
    packet_count = 0;
    for (int c = 0; c < job.ncomp; c++)
    for (int r = 0; r <= job.comp[c].levels; r++)
    foreach (precincts[c][r][p]) begin
      prc = precincts[c][r][p];
      for (int b = 0; b < prc.bands; b++)
      foreach (prc.blocks[b][i]) begin
        order.push_back(prc.blocks[b][i]);
        block_precinct[prc.blocks[b][i]] = prc;
        block_band[prc.blocks[b][i]] = b;
        block_packet[prc.blocks[b][i]] = packet_count;
      end
      packet_count++;
    end
  endfunction

  // Pass count of the block's last hull point at or above the threshold
  function void set_threshold_points(int l, int threshold);
    int point;
    foreach (blocks[k]) begin
      point = (l == 0) ? 0 : blocks[k].layer_end[l-1];
      for (int p = 0; p < blocks[k].passes; p++)
      if (blocks[k].hull[p] && blocks[k].slope[p] >= threshold && p + 1 > point) point = p + 1;
      blocks[k].layer_end[l] = point;
    end
  endfunction

  function int next_hull(hd_model_block blk, int after);
    for (int p = after; p < blk.passes; p++) if (blk.hull[p]) return p + 1;
    return -1;
  endfunction

  // Exact byte count of every tile-part through layer l
  function longint unsigned tile_total(int l);
    longint unsigned total;
    packetize(l + 1);
    total = first_part_header + (tile_parts - 1) * 14;
    foreach (packets[i]) total += packets[i].header.size() + packets[i].body.size();
    return total;
  endfunction


  // ---------------------------------------------------------------------------
  // Packets
  // ---------------------------------------------------------------------------

  function void packetize(int layer_count);
    pkt_pos_t order[$];
    hd_model_packet pkt;
    hd_model_precinct prc;
    progression(order);
    packets.delete();
    foreach (blocks[k]) begin
      blocks[k].lblock = 3;
      blocks[k].passes_sent = 0;
      blocks[k].bytes_sent = 0;
      blocks[k].first_layer = 1 << 30;
      for (int l = job.layers - 1; l >= 0; l--)
      if (blocks[k].layer_end[l] > 0) blocks[k].first_layer = l;
    end
    for (int c = 0; c < job.ncomp; c++)
    for (int r = 0; r <= job.comp[c].levels; r++)
    foreach (precincts[c][r][p]) begin
      prc = precincts[c][r][p];
      for (int b = 0; b < prc.bands; b++) begin
        if (prc.cols[b] == 0) continue;
        prc.inclusion[b].reset();
        prc.zero_planes[b].reset();
        for (int y = 0; y < prc.rows[b]; y++)
        for (int x = 0; x < prc.cols[b]; x++) begin
          prc.inclusion[b].set_leaf(x, y, blocks[prc.blocks[b][y*prc.cols[b]+x]].first_layer);
          prc.zero_planes[b].set_leaf(x, y, blocks[prc.blocks[b][y*prc.cols[b]+x]].zero_planes);
        end
        prc.inclusion[b].update();
        prc.zero_planes[b].update();
      end
    end
    foreach (order[i]) begin
      if (order[i].layer >= layer_count) continue;
      pkt = reuse_packet(packets.size());
      pkt.layer = order[i].layer;
      pkt.res = order[i].res;
      pkt.comp = order[i].comp;
      pkt.precinct = order[i].precinct;
      pkt.nsop = packets.size() % 65536;
      code_packet(pkt);
      packets.push_back(pkt);
    end
    split_parts();
  endfunction

  // Exact bytes of the committed tile-parts through layer l
  function longint unsigned bytes_through(int l);
    longint unsigned total;
    int              last;
    bit              used;
    total = 0;
    for (int part = 0; part < tile_parts; part++) begin
      last = (part + 1 < tile_parts) ? part_first[part+1] : packets.size();
      used = 0;
      for (int i = part_first[part]; i < last; i++)
      if (packets[i].layer <= l) begin
        total += packets[i].header.size() + packets[i].body.size();
        used = 1;
      end
      if (used) total += (part == 0) ? first_part_header : 14;
    end
    return total;
  endfunction

  // Tile-part starts: a new part where the outermost index changes
  function void split_parts();
    int key;
    int last_key;
    part_first.delete();
    last_key = -1;
    foreach (packets[i]) begin
      case (job.prog)
        PROG_LRCP:            key = packets[i].layer;
        PROG_RLCP, PROG_RPCL: key = packets[i].res;
        default:              key = packets[i].comp;
      endcase
      if (!job.tp_split) key = 0;
      if (i == 0 || key != last_key) part_first.push_back(i);
      last_key = key;
    end
    if (part_first.size() == 0) part_first.push_back(0);
    tile_parts = part_first.size();
  endfunction

  // Packet objects are kept across the many dry runs of the allocation,
  // because the simulator frees unused objects only when time advances.
  function hd_model_packet reuse_packet(int i);
    hd_model_packet pkt;
    if (i == packet_pool.size()) begin
      pkt = new();
      packet_pool.push_back(pkt);
    end
    pkt = packet_pool[i];
    pkt.header.delete();
    pkt.body.delete();
    pkt.body_block.delete();
    pkt.body_offset.delete();
    pkt.body_length.delete();
    return pkt;
  endfunction

  function void code_packet(hd_model_packet pkt);
    hd_model_precinct  prc;
    hd_model_block     blk;
    hd_model_bitwriter bits;
    bit                nonempty;
    int                l;
    int                count;
    int                start;
    l = pkt.layer;
    prc = precincts[pkt.comp][pkt.res][pkt.precinct];
    bits = header_bits;
    bits.clear();

    nonempty = 0;
    for (int b = 0; b < prc.bands; b++)
    foreach (prc.blocks[b][i])
    if (blocks[prc.blocks[b][i]].layer_end[l] > blocks[prc.blocks[b][i]].passes_sent) nonempty = 1;
    bits.put(nonempty);

    if (nonempty) begin
      for (int b = 0; b < prc.bands; b++)
      foreach (prc.blocks[b][i]) begin
        blk   = blocks[prc.blocks[b][i]];
        count = blk.layer_end[l] - blk.passes_sent;
        if (blk.first_layer >= l)
          prc.inclusion[b].encode(bits, i % prc.cols[b], i / prc.cols[b], l + 1);
        else bits.put(count > 0);
        if (count <= 0) continue;
        if (blk.first_layer == l)
          prc.zero_planes[b].encode(bits, i % prc.cols[b], i / prc.cols[b], 1 << 30);
        put_pass_count(bits, count);
        put_lengths(bits, blk, blk.passes_sent, blk.layer_end[l], blk.bytes_sent,
                    blk.contribution_end(l));
      end
    end
    bits.flush();

    if (job.sop) begin
      pkt.header.push_back(8'hFF);
      pkt.header.push_back(8'h91);
      pkt.header.push_back(8'h00);
      pkt.header.push_back(8'h04);
      pkt.header.push_back(8'(pkt.nsop >> 8));
      pkt.header.push_back(8'(pkt.nsop));
    end
    foreach (bits.bytes[i]) pkt.header.push_back(bits.bytes[i]);
    if (job.eph) begin
      pkt.header.push_back(8'hFF);
      pkt.header.push_back(8'h92);
    end


    // body in header order
    for (int b = 0; b < prc.bands; b++)
    foreach (prc.blocks[b][i]) begin
      blk = blocks[prc.blocks[b][i]];
      if (blk.layer_end[l] <= blk.passes_sent) continue;
      start = blk.bytes_sent;
      pkt.body_block.push_back(blk.index);
      pkt.body_offset.push_back(pkt.body.size());
      pkt.body_length.push_back(blk.contribution_end(l) - start);
      for (int j = start; j < blk.contribution_end(l); j++) pkt.body.push_back(blk.data[j]);
      blk.passes_sent = blk.layer_end[l];
      blk.bytes_sent  = blk.contribution_end(l);
    end
  endfunction

  static function void put_pass_count(hd_model_bitwriter bits, int count);
    if (count == 1) bits.put(0);
    else if (count == 2) bits.put_bits(2, 2);
    else if (count <= 5) begin
      bits.put_bits(3, 2);
      bits.put_bits(count - 3, 2);
    end else if (count <= 36) begin
      bits.put_bits(15, 4);
      bits.put_bits(count - 6, 5);
    end else begin
      bits.put_bits(511, 9);
      bits.put_bits(count - 37, 7);
    end
  endfunction

  // One length per codeword segment, after the Lblock increment
  // A contribution that ends inside a pass closes its last segment there
  static function void put_lengths(hd_model_bitwriter bits, hd_model_block blk, int first, int last,
                                   int first_byte, int last_byte);
    int seg_passes[$];
    int seg_bytes [$];
    int start;
    int count;
    int need;
    int raise;
    start = first_byte;
    count = 0;
    for (int p = first; p < last; p++) begin
      count++;
      if (p == last - 1) begin
        seg_passes.push_back(count);
        seg_bytes.push_back(last_byte - start);
      end else if (blk.term[p]) begin
        seg_passes.push_back(count);
        seg_bytes.push_back(blk.length_at(p + 1) - start);
        start = blk.length_at(p + 1);
        count = 0;
      end
    end
    raise = 0;
    foreach (seg_bytes[i]) begin
      need = floor_log2(seg_bytes[i]) + 1 - floor_log2(seg_passes[i]) - blk.lblock;
      if (need > raise) raise = need;
    end
    for (int i = 0; i < raise; i++) bits.put(1);
    bits.put(0);
    blk.lblock += raise;
    foreach (seg_bytes[i]) bits.put_bits(seg_bytes[i], blk.lblock + floor_log2(seg_passes[i]));
  endfunction

  // ---------------------------------------------------------------------------
  // Progression
  // ---------------------------------------------------------------------------

  function void progression(ref pkt_pos_t order[$]);
    longint xs[$];
    longint ys[$];
    int     n;
    order.delete();
    case (job.prog)
      PROG_LRCP: begin
        for (int l = 0; l < job.layers; l++)
        for (int r = 0; r <= levels_max; r++)
        for (int c = 0; c < job.ncomp; c++)
        if (r <= job.comp[c].levels)
          foreach (precincts[c][r][p])
          order.push_back('{layer: l, res: r, comp: c, precinct: p});
      end
      PROG_RLCP: begin
        for (int r = 0; r <= levels_max; r++)
        for (int l = 0; l < job.layers; l++)
        for (int c = 0; c < job.ncomp; c++)
        if (r <= job.comp[c].levels)
          foreach (precincts[c][r][p])
          order.push_back('{layer: l, res: r, comp: c, precinct: p});
      end
      default: begin
        positions(xs, ys);
        if (job.prog == PROG_RPCL) begin
          for (int r = 0; r <= levels_max; r++)
          foreach (ys[j])
          foreach (xs[i])
          for (int c = 0; c < job.ncomp; c++) emit_position(order, c, r, xs[i], ys[j]);
        end else if (job.prog == PROG_PCRL) begin
          foreach (ys[j])
          foreach (xs[i])
          for (int c = 0; c < job.ncomp; c++)
          for (int r = 0; r <= job.comp[c].levels; r++) emit_position(order, c, r, xs[i], ys[j]);
        end else begin
          for (int c = 0; c < job.ncomp; c++)
          foreach (ys[j])
          foreach (xs[i])
          for (int r = 0; r <= job.comp[c].levels; r++) emit_position(order, c, r, xs[i], ys[j]);
        end
      end
    endcase
  endfunction

  // Tile origin, then every multiple of the smallest precinct step
  function void positions(ref longint xs[$], ref longint ys[$]);
    int     step_x;
    int     step_y;
    longint v;
    step_x = 30;
    step_y = 30;
    for (int c = 0; c < job.ncomp; c++)
    for (int r = 0; r <= job.comp[c].levels; r++) begin
      step_x = min_int(step_x, job.comp[c].ppx[r] + job.comp[c].levels - r);
      step_y = min_int(step_y, job.comp[c].ppy[r] + job.comp[c].levels - r);
    end
    xs.delete();
    ys.delete();
    xs.push_back(job.tx0);
    v = ((job.tx0 >> step_x) + 1) << step_x;
    for (; v < job.tx1; v += longint'(1) << step_x) xs.push_back(v);
    ys.push_back(job.ty0);
    v = ((job.ty0 >> step_y) + 1) << step_y;
    for (; v < job.ty1; v += longint'(1) << step_y) ys.push_back(v);
  endfunction

  function void emit_position(ref pkt_pos_t order[$], input int c, input int r, input longint x,
                              input longint y);
    int     shift;
    int     ppx;
    int     ppy;
    longint mask_x;
    longint mask_y;
    int     i;
    int     j;
    if (r > job.comp[c].levels || prec_cols[c][r] == 0) return;
    shift = job.comp[c].levels - r;
    ppx = job.comp[c].ppx[r];
    ppy = job.comp[c].ppy[r];
    mask_x = (longint'(1) << (ppx + shift)) - 1;
    mask_y = (longint'(1) << (ppy + shift)) - 1;
    if (!((y & mask_y) == 0 || (y == job.ty0 && ((res_y0[c][r] << shift) & mask_y) != 0)))
      return;
    if (!((x & mask_x) == 0 || (x == job.tx0 && ((res_x0[c][r] << shift) & mask_x) != 0)))
      return;
    i = int'((ceil_div_pow2(x, shift) >> ppx) - (res_x0[c][r] >> ppx));
    j = int'((ceil_div_pow2(y, shift) >> ppy) - (res_y0[c][r] >> ppy));
    for (int l = 0; l < job.layers; l++)
    order.push_back('{layer: l, res: r, comp: c, precinct: j * prec_cols[c][r] + i});
  endfunction

endclass
