// =============================================================================
// hd_tb_cover.svh
// Cover points of the test plan
// =============================================================================

// -----------------------------------------------------------------------------
// Model results of one job that the cover points need
// -----------------------------------------------------------------------------

class hd_tb_job_facts;
  bit tile_coded;
  bit band_empty;
  bit band_one_wide;
  bit band_one_high;
  bit band_full;
  bit block_no_one_bit;
  bit block_every_plane;
  bit run_break       [4];
  bit carry_stuffed;
  bit final_ff_dropped;
  int largest_mb      [4];
  int largest_planes  [4];
endclass

class hd_tb_cover;

  // ---------------------------------------------------------------------------
  // Covergroups, one per cover point
  // ---------------------------------------------------------------------------

  covergroup components_mct with function sample (int comps, bit mct);
    // Array bins are named by index here, not by value, so each count
    // gets a bin of its own name.
    cp_comps: coverpoint comps {
      bins one = {1};
      bins two = {2};
      bins three = {3};
      bins four = {4};
    }
    cp_mct: coverpoint mct;
    x_comps_mct: cross cp_comps, cp_mct;
  endgroup

  covergroup precision with function sample (int bits, bit is_signed);
    cp_bits: coverpoint bits {
      bins one = {1};
      bins two_to_8 = {[2 : 8]};
      bins nine_to_15 = {[9 : 15]};
      bins sixteen = {16};
    }
    cp_signed: coverpoint is_signed;
    x_bits_signed: cross cp_bits, cp_signed;
  endgroup

  covergroup levels with function sample (int count);
    cp_levels: coverpoint count {bins levels[] = {[0 : 5]};}
  endgroup

  covergroup block_size with function sample (int xcb, int ycb);
    cp_xcb: coverpoint xcb {bins xcb[] = {[2 : 6]};}
    cp_ycb: coverpoint ycb {bins ycb[] = {[2 : 6]};}
  endgroup

  // kind: a flag index 0 to 5, 6 for no flag, 7 for every flag
  covergroup style_flags with function sample (int kind);
    cp_style: coverpoint kind {
      bins bypass = {0};
      bins reset = {1};
      bins terminate_all = {2};
      bins vertically_causal = {3};
      bins predictable = {4};
      bins segmentation = {5};
      bins none = {6};
      bins all = {7};
    }
  endgroup

  covergroup progression with function sample (int order, bit split);
    cp_order: coverpoint order {
      bins lrcp = {0};
      bins rlcp = {1};
      bins rpcl = {2};
      bins pcrl = {3};
      bins cprl = {4};
    }
    cp_split: coverpoint split;
    x_order_split: cross cp_order, cp_split;
  endgroup

  // kind: 0 aligned, 1 odd, 2 even but unaligned
  covergroup tile_origin with function sample (int kind);
    cp_origin: coverpoint kind {
      bins aligned = {0};
      bins odd = {1};
      bins unaligned = {2};
    }
  endgroup

  // kind: 0 empty, 1 one sample wide, 2 one sample high, 3 full
  covergroup band_shape with function sample (int kind);
    cp_shape: coverpoint kind {
      bins empty = {0};
      bins one_wide = {1};
      bins one_high = {2};
      bins full = {3};
    }
  endgroup

  // kind: 0 to 3 a run broken at that row, 4 no one bit, 5 every plane
  covergroup block_content with function sample (int kind);
    cp_content: coverpoint kind {
      bins run_row_0 = {0};
      bins run_row_1 = {1};
      bins run_row_2 = {2};
      bins run_row_3 = {3};
      bins no_one_bit = {4};
      bins every_plane = {5};
    }
  endgroup

  // kind: 0 carry into a stuffed 0xFF, 1 final 0xFF dropped
  covergroup mq_termination with function sample (int kind);
    cp_termination: coverpoint kind {
      bins carry_stuffed = {0};
      bins final_ff_dropped = {1};
    }
  endgroup

  covergroup layers with function sample (int count, bit budgeted, bit impossible);
    cp_count: coverpoint count {
      bins one = {1};
      bins two_to_15 = {[2 : 15]};
      bins sixteen = {16};
    }
    cp_budgeted: coverpoint budgeted;
    x_count_budgeted: cross cp_count, cp_budgeted;
    cp_impossible: coverpoint impossible {bins impossible = {1};}
  endgroup

  // reason is -1 unless the job was refused
  covergroup result with function sample (int code, int reason);
    cp_code: coverpoint code {
      bins ok = {0};
      bins refused = {1};
      bins axi_a_read = {2};
      bins axi_a_write = {3};
      bins axi_b_read = {4};
      bins axi_b_write = {5};
      bins out_full = {6};
      bins coef_overflow = {7};
      bins aborted = {8};
    }
    cp_reason: coverpoint reason {bins reasons[] = {[1 : 19]};}
  endgroup

  // kind: 0 shift zero, 1 shift at the largest Mb, 2 Mb + s of 50
  covergroup roi with function sample (int kind);
    cp_roi: coverpoint kind {
      bins shift_zero = {0};
      bins largest_mb = {1};
      bins planes_50 = {2};
    }
  endgroup

  function new();
    components_mct = new();
    precision      = new();
    levels         = new();
    block_size     = new();
    style_flags    = new();
    progression    = new();
    tile_origin    = new();
    band_shape     = new();
    block_content  = new();
    mq_termination = new();
    layers         = new();
    result         = new();
    roi            = new();
  endfunction

  // ---------------------------------------------------------------------------
  // Sampling of one finished job
  // ---------------------------------------------------------------------------

  function void sample(hd_tb_job job, hd_tb_job_facts facts, hd_tb_status status);
    bit budgeted = 0;

    components_mct.sample(job.ncomp, job.mct);
    progression.sample(job.prog, job.tp_split);
    tile_origin.sample(origin_kind(job));
    foreach (job.budget[l]) if (l < job.layers && job.budget[l] != 0) budgeted = 1;
    layers.sample(job.layers, budgeted, status.flags[hd_pkg::FLAG_BUDGET_IMPOSSIBLE]);
    result.sample(status.result, (status.result == hd_pkg::RES_REFUSED) ? status.flags : -1);

    for (int c = 0; c < job.ncomp && c < 4; c++) begin
      hd_tb_comp comp = job.comp[c];
      precision.sample(comp.precision, comp.is_signed);
      levels.sample(comp.levels);
      block_size.sample(comp.xcb, comp.ycb);
      if (comp.style == 0) style_flags.sample(6);
      if (comp.style == 6'h3f) style_flags.sample(7);
      for (int flag = 0; flag < 6; flag++) if (comp.style[flag]) style_flags.sample(flag);
      if (facts != null && facts.tile_coded && job.roi_enable != 0) begin
        if (comp.roi_shift == 0) roi.sample(0);
        else if (comp.roi_shift == facts.largest_mb[c]) roi.sample(1);
        if (facts.largest_planes[c] == 50) roi.sample(2);
      end
    end

    if (facts == null || !facts.tile_coded) return;
    if (facts.band_empty) band_shape.sample(0);
    if (facts.band_one_wide) band_shape.sample(1);
    if (facts.band_one_high) band_shape.sample(2);
    if (facts.band_full) band_shape.sample(3);
    foreach (facts.run_break[row]) if (facts.run_break[row]) block_content.sample(row);
    if (facts.block_no_one_bit) block_content.sample(4);
    if (facts.block_every_plane) block_content.sample(5);
    if (facts.carry_stuffed) mq_termination.sample(0);
    if (facts.final_ff_dropped) mq_termination.sample(1);
  endfunction

  // The smallest precinct step on the reference grid decides alignment.
  static function int origin_kind(hd_tb_job job);
    longint step_x = 64'd1 << 40;
    longint step_y = 64'd1 << 40;
    if (job.tx0() % 2 == 1 || job.ty0() % 2 == 1) return 1;
    for (int c = 0; c < job.ncomp && c < 4; c++)
    for (int r = 0; r <= job.comp[c].levels && r < 6; r++) begin
      int shift_x = job.comp[c].ppx[r] + job.comp[c].levels - r;
      int shift_y = job.comp[c].ppy[r] + job.comp[c].levels - r;
      if (shift_x < 40 && (64'd1 << shift_x) < step_x) step_x = 64'd1 << shift_x;
      if (shift_y < 40 && (64'd1 << shift_y) < step_y) step_y = 64'd1 << shift_y;
    end
    return (job.tx0() % step_x == 0 && job.ty0() % step_y == 0) ? 0 : 2;
  endfunction
endclass
