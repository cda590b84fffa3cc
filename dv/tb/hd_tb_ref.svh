// =============================================================================
// hd_tb_ref.svh
// Reference-model wrapper giving each job's expected output
// =============================================================================

class hd_tb_expect;
  bit                  valid;
  int                  result;
  int                  flags;
  byte unsigned        bytes  [$];
  hd_model_pkg::span_t spans  [$];
  string               note;
  longint              pairs;

  // exact bytes through each layer, and whether the last layer sends every pass
  longint              layer_bytes[$];
  bit                  all_passes;

  // the model's lossless size, effective budget and fill case of each layer
  longint              lossless_bytes[$];
  longint              effective_budget[$];
  hd_model_pkg::fill_case_e fill_case[$];
  string               fill_note[$];
  hd_model_pkg::fill_case_e fill_row[$];
  bit                  layer_impossible[$];
  hd_tb_job_facts      facts;

  // tile size for the status watchdog
  int                  blocks;
  longint              passes;
  int                  packets;
  longint              lane_work;
  longint              lane_work_max;
  int                  budget_layers;

  // most bit-planes coded in one block, for the decoders' own limits
  int                  coded_planes;

  // Quantized 9/7 blocks, each as component, resolution, band, x0, y0,
  // width and height followed by its signed indices row by row
  longint              quantized[$];

  // What the model placed at an offset of its codestream
  function string where(int unsigned offset);
    foreach (spans[i])
    if (offset >= spans[i].offset && offset < spans[i].offset + spans[i].length)
      return $sformatf(
          "%s, byte %0d of %0d", spans[i].name, offset - spans[i].offset, spans[i].length
      );
    return "";
  endfunction
endclass

class hd_tb_ref;
  hd_model_pkg::hd_model_mem model_mem;
  hd_model_pkg::hd_model     model;
  hd_tb_limits               limits;
  int unsigned               work_base;
  int unsigned               slot_size;
  bit                        count_pairs;
  bit                        classify_every;

  function new(hd_tb_limits limits);
    this.limits = limits;
    reset();
  endfunction

  // Reset drops the main header, as the encoder does
  function void reset();
    model_mem       = new();
    model           = new(model_mem, limits.levels_max, limits.cb_max_log2);
    model.slot_size = slot_size;
  endfunction

  function void set_work_area(int unsigned base, int unsigned size);
    work_base       = base;
    slot_size       = size;
    model.slot_size = size;
  endfunction

  // The model reads its own copy of the tile's source samples.
  function void copy_sources(hd_tb_job job, hd_tb_mem mem);
    if (job.ncomp < 1 || job.ncomp > 4 || job.tx1() <= job.tx0() || job.ty1() <= job.ty0()) return;
    if (job.tx1() - job.tx0() > 1024 || job.ty1() - job.ty0() > 1024) return;
    for (int c = 0; c < job.ncomp; c++)
    for (int unsigned y = job.ty0(); y < job.ty1(); y++)
    for (int unsigned x = job.tx0(); x < job.tx1(); x++) begin
      int unsigned addr = job.sample_addr(c, x, y);
      model_mem.write8(addr, mem.read_byte(addr));
      model_mem.write8(addr + 1, mem.read_byte(addr + 1));
    end
  endfunction

  // Tile facts for the cover points, from the model run just made
  function hd_tb_job_facts job_facts(hd_tb_job job, int carries_before, int drops_before,
                                     int breaks_before[4]);
    hd_tb_job_facts found = new();
    if (model.result != hd_pkg::RES_OK || model.tile == null) return found;
    found.tile_coded       = 1;
    found.carry_stuffed    = hd_model_pkg::hd_model_mq::carry_stuffed_flushes > carries_before;
    found.final_ff_dropped = hd_model_pkg::hd_model_mq::final_ff_drops > drops_before;
    foreach (found.run_break[row])
    found.run_break[row] = hd_model_pkg::hd_model_coder::run_breaks[row] > breaks_before[row];

    // bands
    for (int c = 0; c < job.ncomp && c < 4; c++)
    foreach (model.tile.bands[c][k]) begin
      hd_model_pkg::hd_model_band band = model.tile.bands[c][k];
      int width = band.width();
      int height = band.height();
      if (width == 0 || height == 0) found.band_empty = 1;
      else if (width == 1) found.band_one_wide = 1;
      else if (height == 1) found.band_one_high = 1;
      else if (width >= (1 << band.xcb) && height >= (1 << band.ycb)) found.band_full = 1;
      if (band.mb > found.largest_mb[c]) found.largest_mb[c] = band.mb;
    end

    // blocks
    foreach (model.tile.blocks[k]) begin
      hd_model_pkg::hd_model_block block = model.tile.blocks[k];
      if (block.planes > 0 && block.zero_planes == block.planes) found.block_no_one_bit = 1;
      if (block.planes > 0 && block.zero_planes == 0) found.block_every_plane = 1;
      if (block.comp < 4 && block.planes > found.largest_planes[block.comp])
        found.largest_planes[block.comp] = block.planes;
    end
    return found;
  endfunction

  // Lane work of a block counts one pair a clock for every sample in each
  // coded plane and its sign, the segmentation symbols and a four-sample
  // column a clock for the fetch.
  function void size_tile(hd_tb_expect expected, hd_tb_job job);
    hd_model_pkg::hd_model_tile tile = model.tile;
    expected.blocks  = tile.blocks.size();
    expected.packets = tile.packets.size();
    foreach (tile.blocks[k]) begin
      longint samples = longint'(tile.blocks[k].width) * tile.blocks[k].height;
      longint planes = (tile.blocks[k].passes + 2) / 3;
      longint work = samples * (planes + 1) + 4 * planes + samples / 4 + 8 * tile.blocks[k].zero_planes;
      if (tile.blocks[k].passes > 0 &&
          tile.blocks[k].planes - tile.blocks[k].zero_planes > expected.coded_planes)
        expected.coded_planes = tile.blocks[k].planes - tile.blocks[k].zero_planes;
      expected.passes    += tile.blocks[k].passes;
      expected.lane_work += work;
      if (work > expected.lane_work_max) expected.lane_work_max = work;
    end
    for (int l = 0; l < job.layers; l++) if (job.budget[l] != 0) expected.budget_layers = l + 1;
  endfunction

  function void keep_indices(hd_tb_expect expected);
    foreach (model.tile.blocks[k]) begin
      hd_model_pkg::hd_model_block block = model.tile.blocks[k];
      if (!block.irreversible) continue;
      expected.quantized.push_back(block.comp);
      expected.quantized.push_back(block.res);
      expected.quantized.push_back(block.band);
      expected.quantized.push_back(block.x0);
      expected.quantized.push_back(block.y0);
      expected.quantized.push_back(block.width);
      expected.quantized.push_back(block.height);
      foreach (block.words[i]) begin
        int magnitude = int'(block.words[i][hd_pkg::MAG_W-1:0]);
        expected.quantized.push_back(block.words[i][hd_pkg::COEF_SIGN_BIT] ? -magnitude : magnitude);
      end
    end
  endfunction

  // Jobs are predicted in submission order, so an image's later tiles see
  // the main header fixed by its first tile.
  function hd_tb_expect predict(hd_tb_job job, const ref int words[DESC_WORDS], hd_tb_mem mem);
    hd_tb_expect expected = new();
    logic [31:0] desc          [128];
    int          carries_before;
    int          drops_before;
    int          breaks_before [  4];
    foreach (desc[i]) desc[i] = words[i];
    copy_sources(job, mem);
    carries_before = hd_model_pkg::hd_model_mq::carry_stuffed_flushes;
    drops_before   = hd_model_pkg::hd_model_mq::final_ff_drops;
    breaks_before  = hd_model_pkg::hd_model_coder::run_breaks;
    model.keep_symbols = count_pairs;
    model.classify_every = classify_every;
    model.run_job(desc);
    expected.facts = job_facts(job, carries_before, drops_before, breaks_before);
    if (count_pairs && model.tile != null)
      foreach (model.tile.blocks[k])
      foreach (model.tile.blocks[k].syms[i])
      if (model.tile.blocks[k].syms[i].op == hd_pkg::SYM_CX) expected.pairs++;
    if (count_pairs)
      hd_tb_report::info($sformatf(
                         "model: %0d context-decision pairs, %0.2f a sample",
                         expected.pairs,
                         real'(expected.pairs) / real'(job.samples())
                         ));
    if (model.result == hd_pkg::RES_OK && model.tile != null) begin
      size_tile(expected, job);
      keep_indices(expected);
      expected.all_passes = model.tile.every_pass_sent();
      for (int l = 0; l < job.layers; l++) begin
        expected.layer_bytes.push_back(model.tile.bytes_through(l));
        expected.lossless_bytes.push_back(model.tile.lossless_bytes[l]);
        expected.effective_budget.push_back(model.tile.effective_budget[l]);
        expected.fill_case.push_back(model.tile.fill_case[l]);
        expected.fill_note.push_back(model.tile.fill_note[l]);
        expected.fill_row.push_back(model.tile.fill_row[l]);
        expected.layer_impossible.push_back(model.tile.layer_impossible[l]);
      end
    end
    expected.valid  = 1;
    expected.result = int'(model.result);
    expected.flags  = int'(model.flags);
    expected.bytes  = model.out;
    expected.spans  = model.spans;
    return expected;
  endfunction
endclass
