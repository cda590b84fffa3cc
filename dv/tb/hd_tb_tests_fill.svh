// =============================================================================
// hd_tb_tests_fill.svh
// Layer fill against the 97% rule
// =============================================================================

// Shapes of the one-layer tests, two components each: tile size, ROI shift
// and style of each component (shift 0 without ROI), budget, and the
// lossless size that the drawn tile must have
localparam int FILL_SHAPES                         = 3;
localparam int FILL_SHAPE_WIDTH   [FILL_SHAPES]     = '{11, 8, 11};
localparam int FILL_SHAPE_HEIGHT  [FILL_SHAPES]     = '{5, 8, 24};
localparam int FILL_SHAPE_SHIFT   [FILL_SHAPES] [2] = '{'{11, 14}, '{14, 21}, '{0, 0}};
localparam int FILL_SHAPE_STYLE   [FILL_SHAPES] [2] = '{'{'h00, 'h2a}, '{'h1a, 'h2a}, '{'h0a, 'h00}};
localparam int FILL_SHAPE_BUDGET  [FILL_SHAPES]     = '{90, 422, 68};
localparam int FILL_SHAPE_LOSSLESS[FILL_SHAPES]     = '{156, 443, 82};

// One budgeted layer of the sweep whose lossless size is above its budget
class hd_tb_fill_layer;
  int                       tile;
  int                       layer;
  longint                   bytes;
  longint                   budget;
  longint                   lossless;
  longint                   tile_bytes;
  hd_model_pkg::fill_case_e row;
  string                    note;

  function real fill();
    return real'(bytes) / real'(budget);
  endfunction
endclass

class hd_tb_fill_tests;
  hd_tb_env env;
  int       seed;

  // per fill case of the model: layers seen, below 97%, lowest fill
  int       row_seen   [10];
  int       row_below  [10];
  real      row_lowest [10];
  string    row_case   [10];

  function new(hd_tb_env env, int seed);
    this.env  = env;
    this.seed = seed;
    foreach (row_lowest[i]) begin
      row_lowest[i] = 2.0;
      row_case[i]   = "none";
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Fill table rows
  // ---------------------------------------------------------------------------

  // Row of the fill table of the encoder specification, section 10.1, in
  // table order, or 0 for a case the table does not hold
  static function int table_row(hd_model_pkg::fill_case_e fill_case);
    case (fill_case)
      hd_model_pkg::FILL_LATER_BUDGET: return 1;
      hd_model_pkg::FILL_HEADER_BITS:  return 2;
      hd_model_pkg::FILL_TERMINATED:   return 3;
      hd_model_pkg::FILL_SIXTEEN:      return 4;
      hd_model_pkg::FILL_CUT_REST:     return 5;
      hd_model_pkg::FILL_CUT_HEADER:   return 6;
      hd_model_pkg::FILL_CUT_COUNT:    return 7;
      default:                         return 0;
    endcase
  endfunction

  static function string row_name(hd_model_pkg::fill_case_e fill_case);
    int row = table_row(fill_case);
    if (fill_case == hd_model_pkg::FILL_REACHED) return "no case of the table";
    if (row == 0)
      return {"outside the table, ", hd_tb_scoreboard::fill_case_name(fill_case)};
    return $sformatf("row %0d, %s", row, hd_tb_scoreboard::fill_case_name(fill_case));
  endfunction

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  static function void one_tile(hd_tb_job job, int x0, int y0, int width, int height);
    job.xosiz  = x0;
    job.yosiz  = y0;
    job.xtosiz = x0;
    job.ytosiz = y0;
    job.xsiz   = x0 + width;
    job.ysiz   = y0 + height;
    job.xtsiz  = width;
    job.ytsiz  = height;
    job.count_tiles();
  endfunction

  // Places the image and gives the one tile of the job
  function hd_tb_job place(hd_tb_job base_job, hd_tb_image image);
    hd_tb_job jobs[$];
    env.gen.place_image(base_job, image, env.mem);
    env.gen.expand(base_job, jobs);
    return jobs[0];
  endfunction

  // ---------------------------------------------------------------------------
  // One-layer tiles with a budget far above the empty total
  // ---------------------------------------------------------------------------

  // Draws the other values of a shape's tile from its index. A draw whose
  // guard bits cannot give the shape's ROI shift as the largest Mb gives
  // null.
  function hd_tb_job shape_tile(int shape, int index, output hd_tb_image image);
    hd_tb_rand rng = new(64'd1000003 * shape + index);
    hd_tb_job  job = new($sformatf("fill_shape%0d_%0d", shape, index));
    int        width = FILL_SHAPE_WIDTH[shape];
    int        height = FILL_SHAPE_HEIGHT[shape];
    bit        is_signed = rng.chance(30);
    bit        lossy = rng.chance(30);
    int        step_offset = rng.range(-3, 2);
    int        rectangles = rng.range(1, 2);

    // components
    job.ncomp = 2;
    for (int c = 0; c < 2; c++) begin
      int precision = (c == 1 && rng.chance(50)) ? job.comp[0].precision : rng.range(1, 16);
      int levels = rng.range(0, 3);
      int top = 0;
      env.gen.set_comp(job, c, precision, is_signed, levels, rng.range(2, 5), rng.range(2, 5));
      job.comp[c].style = FILL_SHAPE_STYLE[shape][c];
      job.comp[c].irreversible = lossy;
      for (int b = 0; b <= 3 * levels; b++) begin
        int eps = precision + hd_tb_random_job::band_gain(b) + step_offset + rng.range(-1, 1);
        job.comp[c].step_exp[b]  = (eps < 0) ? 0 : eps;
        job.comp[c].step_mant[b] = rng.range(0, 2047);
        if (job.comp[c].step_exp[b] > top) top = job.comp[c].step_exp[b];
      end
      if (!lossy) top = precision + ((levels > 0) ? 2 : 0);
      job.comp[c].guard = (FILL_SHAPE_SHIFT[shape][c] > 0) ? FILL_SHAPE_SHIFT[shape][c] + 1 - top
                                                       : rng.range(1, 4);
      if (rng.chance(30))
        for (int r = 0; r < 6; r++) begin
          job.comp[c].ppx[r] = rng.range(r == 0 ? 0 : 1, 5);
          job.comp[c].ppy[r] = rng.range(r == 0 ? 0 : 1, 5);
        end
    end

    // packets, one layer
    job.prog     = rng.range(0, 4);
    job.sop      = rng.chance(25);
    job.eph      = rng.chance(25);
    job.tp_split = job.prog != 3 && rng.chance(25);
    job.layers   = 1;
    job.budget[0] = FILL_SHAPE_BUDGET[shape];
    one_tile(job, rng.range(0, 40), rng.range(0, 40), width, height);

    // ROI
    if (FILL_SHAPE_SHIFT[shape][0] > 0) begin
      for (int k = 0; k < rectangles; k++) begin
        int x0 = rng.range(0, width);
        int y0 = rng.range(0, height);
        job.roi_rect[k] = '{x0, y0, x0 + rng.range(0, width), y0 + rng.range(0, height)};
        job.roi_enable[k] = 1'b1;
      end
      for (int c = 0; c < 2; c++) job.comp[c].roi_shift = FILL_SHAPE_SHIFT[shape][c];
    end

    // image
    image = new(job.xosiz, job.yosiz, width, height, 2);
    for (int c = 0; c < 2; c++) begin
      image.precision[c] = job.comp[c].precision;
      image.is_signed[c] = is_signed;
    end
    image.noise = real'(rng.range(0, 64));
    image.generate_kind(hd_tb_image_kind_e'(rng.range(0, 4)), rng);
    for (int c = 0; c < 2; c++)
      if (job.comp[c].guard < 1 || job.comp[c].guard > 7) return null;
    return job;
  endfunction

  // The tile of +shape and +index through the encoder, checked against the
  // 97% rule with no case of the fill table excused. With +search=N the
  // model alone looks at N indices from +index and lists the tiles of the
  // shape's lossless size with their fill.
  task test_one_layer();
    int          shape = 0;
    int          index = 0;
    int          search = 0;
    hd_tb_image  image;
    hd_tb_job    base_job;
    hd_tb_job    job;
    hd_tb_job    jobs   [$];
    hd_tb_entry  entries[$];
    hd_tb_ref    probe;

    void'($value$plusargs("shape=%d", shape));
    void'($value$plusargs("index=%d", index));
    void'($value$plusargs("search=%d", search));
    env.init();
    if (shape < 0 || shape >= FILL_SHAPES) begin
      hd_tb_report::error($sformatf("no shape %0d", shape));
      return;
    end

    if (search > 0) begin
      probe = new(env.limits);
      probe.set_work_area(env.work_base, env.slot_size);
      probe.classify_every = 1;
      for (int i = index; i < index + search; i++) begin
        int          fields[FIELDS];
        int          words [DESC_WORDS];
        hd_tb_expect expected;
        base_job = shape_tile(shape, i, image);
        if (base_job == null) continue;
        jobs.delete();
        jobs.push_back(place(base_job, image));
        env.measure_full(jobs);
        if (jobs[0].full_bytes[0] != FILL_SHAPE_LOSSLESS[shape]) continue;
        jobs[0].to_fields(fields);
        hd_tb_desc_pack(fields, words);
        expected = probe.predict(jobs[0], words, env.mem);
        if (expected.result != 0) continue;
        hd_tb_report::info($sformatf("index %0d: %0d of %0d bytes, %s | %s", i,
                                     expected.layer_bytes[0], FILL_SHAPE_BUDGET[shape],
                                     expected.layer_impossible[0] ? "impossible"
                                                                 : row_name(expected.fill_row[0]),
                                     jobs[0].describe()));
      end
      return;
    end

    base_job = shape_tile(shape, index, image);
    if (base_job == null) begin
      hd_tb_report::error($sformatf("index %0d gives no tile of shape %0d", index, shape));
      return;
    end
    job = place(base_job, image);
    jobs.push_back(job);
    env.measure_full(jobs);
    hd_tb_report::info($sformatf("%s, %s noise %0.0f, ROI %h %p", job.describe(),
                                 image.kind.name(), image.noise, job.roi_enable, job.roi_rect));
    if (job.full_bytes[0] != FILL_SHAPE_LOSSLESS[shape])
      hd_tb_report::error($sformatf(
                          "%s: lossless size %0d bytes, the shape needs %0d",
                          job.name,
                          job.full_bytes[0],
                          FILL_SHAPE_LOSSLESS[shape]
                          ));
    env.run_jobs(jobs, entries);
    env.scoreboard.decode_image(base_job.name, image, entries);
    check_strict(base_job.name, entries[0]);
  endtask

  // Every layer above its budget must reach 97% of it
  function void check_strict(string name, hd_tb_entry entry);
    hd_tb_expect expected = entry.expected;
    for (int l = 0; l < expected.layer_bytes.size(); l++) begin
      longint bytes = expected.layer_bytes[l];
      longint budget = entry.job.budget[l];
      real    percent;
      if (budget == 0 || expected.lossless_bytes[l] <= budget) continue;
      percent = 100.0 * real'(bytes) / real'(budget);
      hd_tb_report::info($sformatf(
                         "FILL %s layer %0d: %0d of %0d bytes (%0.1f%%), lossless %0d, %s (%s)",
                         name,
                         l,
                         bytes,
                         budget,
                         percent,
                         expected.lossless_bytes[l],
                         row_name(expected.fill_row[l]),
                         expected.fill_note[l]
                         ));
      if (bytes * 100 < budget * 97)
        hd_tb_report::late_error($sformatf(
                                 "%s: layer %0d reaches %0d of its budget of %0d bytes (%0.1f%%), below 97%% with a lossless size of %0d, %s",
                                 name,
                                 l,
                                 bytes,
                                 budget,
                                 percent,
                                 expected.lossless_bytes[l],
                                 row_name(
                                     expected.fill_row[l]
                                 )
                                 ));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Random sweep
  // ---------------------------------------------------------------------------

  // Tile i of the sweep draws from its own generator, so +first=i +tiles=1
  // gives the same tile alone. Budgets are set from the lossless sizes.
  function hd_tb_job sweep_tile(int index, output hd_tb_image image);
    hd_tb_rand rng = new(64'd7919 * seed + index);
    hd_tb_job  base_job = new($sformatf("fill%0d_%0d", seed, index));
    hd_tb_job  job;
    hd_tb_job  jobs[$];
    int        precision = rng.range(1, 16);
    bit        is_signed = rng.chance(30);
    bit        lossy = rng.chance(30);
    int        width = rng.range(1, 32);
    int        height = rng.range(1, 32);
    int        step_offset = rng.range(-3, 2);
    int        rectangles;
    longint    top;
    real       fraction[$];

    // components
    base_job.ncomp = rng.range(1, 2);
    for (int c = 0; c < base_job.ncomp; c++) begin
      int xcb = rng.range(2, env.limits.cb_max_log2 < 5 ? env.limits.cb_max_log2 : 5);
      int ycb = rng.range(2, env.limits.cb_max_log2 < 5 ? env.limits.cb_max_log2 : 5);
      int levels = rng.range(0, env.limits.levels_max < 3 ? env.limits.levels_max : 3);
      env.gen.set_comp(base_job, c, (c > 0 && rng.chance(30)) ? rng.range(1, 16) : precision,
                       is_signed, levels, xcb, ycb);
      base_job.comp[c].guard = rng.range(1, 4);
      base_job.comp[c].style = rng.chance(25) ? 0 : rng.range(1, 63);
      base_job.comp[c].irreversible = lossy;
      for (int b = 0; b < 16; b++) begin
        int eps = int'(base_job.comp[c].precision) + hd_tb_random_job::band_gain(b) + step_offset
            + rng.range(-1, 1);
        if (eps + int'(base_job.comp[c].guard) - 1 > 30) eps = 31 - base_job.comp[c].guard;
        if (eps < 0) eps = 0;
        base_job.comp[c].step_exp[b]  = eps;
        base_job.comp[c].step_mant[b] = rng.range(0, 2047);
      end
      if (rng.chance(30))
        for (int r = 0; r < 6; r++) begin
          base_job.comp[c].ppx[r] = rng.range(r == 0 ? 0 : 1, 5);
          base_job.comp[c].ppy[r] = rng.range(r == 0 ? 0 : 1, 5);
        end
    end

    // packets and layers
    base_job.prog     = rng.range(0, 4);
    base_job.sop      = rng.chance(25);
    base_job.eph      = rng.chance(25);
    base_job.tp_split = base_job.prog != 3 && rng.chance(25);
    base_job.layers   = rng.chance(50) ? 1 : rng.range(2, 6);
    one_tile(base_job, rng.range(0, 40), rng.range(0, 40), width, height);

    // ROI at the component's largest Mb, or as deep as the plane limit allows
    rectangles = rng.chance(35) ? rng.range(1, 2) : 0;
    for (int k = 0; k < rectangles; k++) begin
      int x0 = rng.range(0, width);
      int y0 = rng.range(0, height);
      base_job.roi_rect[k] = '{x0, y0, x0 + rng.range(0, width), y0 + rng.range(0, height)};
      base_job.roi_enable[k] = 1'b1;
    end
    if (rectangles > 0)
      for (int c = 0; c < base_job.ncomp; c++) begin
        int mb = hd_tb_random_job::largest_mb(base_job, c);
        int shift = rng.chance(40) ? 50 - mb : mb;
        if (shift > 31) shift = 31;
        if (shift >= mb && mb + shift <= 50) base_job.comp[c].roi_shift = shift;
      end

    // image
    image = new(base_job.xosiz, base_job.yosiz, width, height, base_job.ncomp);
    for (int c = 0; c < base_job.ncomp; c++) begin
      image.precision[c] = base_job.comp[c].precision;
      image.is_signed[c] = base_job.comp[c].is_signed;
    end
    image.noise = real'(rng.range(0, 64));
    image.generate_kind(hd_tb_image_kind_e'(rng.range(0, 4)), rng);

    // budgets from 30% to 95% of the lossless size, the last layer open in
    // one tile of four
    job = place(base_job, image);
    jobs.push_back(job);
    env.measure_full(jobs);
    top = job.full_bytes[job.layers-1];
    for (int l = 0; l < job.layers; l++) fraction.push_back(0.30 + 0.65 * rng.unit());
    fraction.sort();
    for (int l = 0; l < job.layers; l++) job.budget[l] = int'(fraction[l] * real'(top));
    for (int l = 0; l < job.layers; l++) if (job.budget[l] < 1) job.budget[l] = 1;
    if (job.layers > 1 && rng.chance(25)) job.budget[job.layers-1] = 0;
    return job;
  endfunction

  function string tile_text(hd_tb_job job, hd_tb_image image);
    string text = $sformatf("%0dx%0d %s, %0d layer(s), budgets", image.width, image.height,
                            image.kind.name(), job.layers);
    for (int l = 0; l < job.layers; l++) text = {text, $sformatf(" %0d", job.budget[l])};
    for (int c = 0; c < job.ncomp; c++)
      text = {text, $sformatf(", c%0d %0d bits %s lv %0d cb %0dx%0d style %02h g %0d roi %0d",
                              c, job.comp[c].precision, job.comp[c].irreversible ? "9/7" : "5/3",
                              job.comp[c].levels, job.comp[c].xcb, job.comp[c].ycb,
                              job.comp[c].style, job.comp[c].guard, job.comp[c].roi_shift)};
    return {text, $sformatf(", prog %0d sop %0d eph %0d tp %0d", job.prog, job.sop, job.eph,
                            job.tp_split)};
  endfunction

  // Tiles on the model alone, every layer above its budget put in a case of
  // the fill table; the lowest tiles below 97% then go through the encoder.
  // A layer below 97% outside the table is an error, as in the scoreboard.
  task test_sweep();
    hd_tb_ref        probe;
    hd_tb_fill_layer short_layers[$];
    int              first = 0;
    int              count = 40;
    int              rtl_count = 1;
    int              rtl_bytes = 3000;
    int              refused;
    int              impossible;
    int              filled;
    int              below;
    int              rtl_tiles[$];

    void'($value$plusargs("first=%d", first));
    void'($value$plusargs("tiles=%d", count));
    void'($value$plusargs("rtl=%d", rtl_count));
    void'($value$plusargs("rtl_bytes=%d", rtl_bytes));
    env.init();
    probe = new(env.limits);
    probe.set_work_area(env.work_base, env.slot_size);
    probe.classify_every = 1;

    for (int i = first; i < first + count; i++) begin
      hd_tb_image  image;
      hd_tb_job    job = sweep_tile(i, image);
      int          fields[FIELDS];
      int          words [DESC_WORDS];
      hd_tb_expect expected;
      string       rows;
      job.to_fields(fields);
      hd_tb_desc_pack(fields, words);
      expected = probe.predict(job, words, env.mem);
      if (expected.result != 0) begin
        refused++;
        hd_tb_report::info($sformatf("tile %0d: %s, result 0x%02h flags 0x%02h", i,
                                     tile_text(job, image), expected.result, expected.flags));
        continue;
      end
      for (int l = 0; l < job.layers; l++) begin
        hd_tb_fill_layer layer;
        int              row;
        if (job.budget[l] == 0 || expected.lossless_bytes[l] <= job.budget[l]) continue;
        if (expected.layer_impossible[l]) begin
          impossible++;
          continue;
        end
        layer            = new();
        layer.tile       = i;
        layer.layer      = l;
        layer.bytes      = expected.layer_bytes[l];
        layer.budget     = job.budget[l];
        layer.lossless   = expected.lossless_bytes[l];
        layer.tile_bytes = job.full_bytes[job.layers-1];
        layer.row        = expected.fill_row[l];
        layer.note       = expected.fill_note[l];
        row              = int'(layer.row);
        filled++;
        row_seen[row]++;
        rows = {rows, $sformatf(" L%0d %0d/%0d %0.1f%% %0d", l, layer.bytes, layer.budget,
                                100.0 * layer.fill(), table_row(layer.row))};
        if (layer.fill() < row_lowest[row]) begin
          row_lowest[row] = layer.fill();
          row_case[row] = $sformatf("seed %0d tile %0d layer %0d, %0d of %0d bytes", seed, i, l,
                                    layer.bytes, layer.budget);
        end
        if (layer.bytes * 100 >= layer.budget * 97) continue;
        below++;
        row_below[row]++;
        short_layers.push_back(layer);
        if (table_row(layer.row) == 0 && layer.row != hd_model_pkg::FILL_REACHED)
          hd_tb_report::late_error($sformatf(
                                   "fill%0d_%0d: layer %0d reaches %0d of its budget of %0d bytes (%0.1f%%), lossless %0d, not a case of the fill table: %s (%s)",
                                   seed,
                                   i,
                                   l,
                                   layer.bytes,
                                   layer.budget,
                                   100.0 * layer.fill(),
                                   layer.lossless,
                                   row_name(
                                       layer.row
                                   ),
                                   layer.note
                                   ));
      end
      hd_tb_report::info($sformatf("tile %0d: %s, lossless %0d,%s", i, tile_text(job, image),
                                   job.full_bytes[job.layers-1], rows));
    end

    // figures per row
    hd_tb_report::info($sformatf(
                       "FILL_SWEEP seed %0d tiles %0d..%0d: refused %0d, impossible layers %0d, layers above their budget %0d, below 97%% %0d",
                       seed,
                       first,
                       first + count - 1,
                       refused,
                       impossible,
                       filled,
                       below
                       ));
    foreach (row_seen[row]) begin
      hd_model_pkg::fill_case_e fill_case = hd_model_pkg::fill_case_e'(row);
      if (row_seen[row] == 0 && table_row(fill_case) == 0) continue;
      hd_tb_report::info($sformatf(
                         "FILL_ROW %s (%s): layers %0d, below 97%% %0d, lowest %0.1f%% (%s)",
                         table_row(fill_case) ? $sformatf("%0d", table_row(fill_case)) : "-",
                         row_name(fill_case),
                         row_seen[row],
                         row_below[row],
                         row_seen[row] ? 100.0 * row_lowest[row] : 0.0,
                         row_case[row]
                         ));
    end

    // The lowest tile of each row, then the lowest of all, go through the
    // encoder, those of at most rtl_bytes lossless bytes only, to keep the
    // run short.
    short_layers.sort() with (item.fill());
    foreach (short_layers[i]) begin
      bit first_of_row = 1;
      for (int k = 0; k < i; k++)
        if (short_layers[k].row == short_layers[i].row &&
            short_layers[k].tile_bytes <= rtl_bytes) first_of_row = 0;
      if (first_of_row) pick_tile(short_layers[i], rtl_bytes, rtl_count, rtl_tiles);
    end
    foreach (short_layers[i]) pick_tile(short_layers[i], rtl_bytes, rtl_count, rtl_tiles);
    foreach (rtl_tiles[i]) begin
      hd_tb_image image;
      hd_tb_job   jobs   [$];
      hd_tb_entry entries[$];
      jobs.push_back(sweep_tile(rtl_tiles[i], image));
      hd_tb_report::info({"encoder run: ", jobs[0].describe()});
      env.run_jobs(jobs, entries);
      env.scoreboard.decode_image(jobs[0].name, image, entries);
    end
  endtask

  function void pick_tile(hd_tb_fill_layer layer, int rtl_bytes, int rtl_count,
                          ref int rtl_tiles[$]);
    if (rtl_tiles.size() >= rtl_count || layer.tile_bytes > rtl_bytes) return;
    foreach (rtl_tiles[k]) if (rtl_tiles[k] == layer.tile) return;
    rtl_tiles.push_back(layer.tile);
    hd_tb_report::info($sformatf("encoder run of tile %0d for layer %0d, %0d of %0d bytes, %s",
                                 layer.tile, layer.layer, layer.bytes, layer.budget,
                                 row_name(layer.row)));
  endfunction

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------

  task run(string name);
    case (name)
      "fill_sweep":     test_sweep();
      "fill_one_layer": test_one_layer();
      default:          hd_tb_report::error({"unknown fill test ", name});
    endcase
  endtask
endclass
