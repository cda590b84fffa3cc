// =============================================================================
// hd_tb_tests_ctrl.svh
// Validation time, interrupt clock and rate-stage clock tests
// =============================================================================

class hd_tb_tests_ctrl extends hd_tb_tests_err;

  // ---------------------------------------------------------------------------
  // Limits
  // ---------------------------------------------------------------------------

  // The specification gives no validation time. A field rule (codes 0x01 to
  // 0x09) is decided from the descriptor and its tile bounds alone, so its
  // entry must not wait for a band walk. The other rules may need one over
  // up to BLOCKS_MAX blocks.
  localparam int FieldClocks   = 2_000;
  localparam int WalkClocks    = 30_000;
  localparam int TileClocks    = 60_000;

  localparam int PortLatency   = 100;
  localparam int ShortLatency  = 2;
  localparam int PassCache     = 8_192;
  localparam int SweepSide     = 40;

  // Port B interval beyond C: the packet job load after the rate result, and
  // the front descriptor load that it may wait for
  localparam int PacketLoad    = 131;
  localparam int FrontWait     = 130;

  // End of the second SUBMIT access, in clocks before the first tile's rate
  // end. The front load starts as the access ends and takes about 130 clocks.
  localparam int FrontOffsetMin  = -10;
  localparam int FrontOffsetMax  = 140;
  localparam int FrontOffsets[18] = '{-10, 0, 1, 2, 3, 4, 5, 6, 8, 10, 20, 40, 60, 80, 100, 120, 130, 140};

  // ---------------------------------------------------------------------------
  // Pin log, one clock count for the APB side and one for port B
  // ---------------------------------------------------------------------------

  longint         apb_clock;
  hd_tb_apb_event apb_log       [$];
  longint         irq_rise      [$];
  longint         irq_fall      [$];

  longint         b_clock;
  longint         b_ar_clock    [32][$];
  bit             b_in_burst    [32];
  longint         b_first_ar    [2];
  longint         b_last_beat0;
  int             b_beats0;
  int             b_bursts0;
  longint         b_latency_min = -1;
  longint         b_latency_max = -1;
  longint         b_latency_first = -1;

  function new(hd_tb_env env, int seed);
    super.new(env, seed);
    clear_b_log();
  endfunction

  static task dispatch(hd_tb_env env, int seed, string name);
    hd_tb_tests_ctrl tests = new(env, seed);
    tests.run_ctrl(name);
  endtask

  task run_ctrl(string name);
    fork
      watch_apb_pins();
      watch_b_pins();
    join_none
    case (name)
      "validate_fields": test_validate_fields();
      "irq_clock":       test_irq_clock();
      "rate_read_bound": test_rate_read_bound();
      "rate_load_short": test_rate_load_short();
      "rate_bound_sweep": test_rate_bound_sweep();
      "rate_front_load": test_rate_front_load();
      default:           hd_tb_report::error({"unknown test ", name});
    endcase
  endtask

  // Every watcher samples the pins on its own clocking block, so both counts
  // advance on the same edges from the start of the test.
  task watch_apb_pins();
    hd_tb_apb_event open;
    bit             irq_was = 0;
    forever begin
      @(env.apb_vif.mon);
      apb_clock++;
      if (!env.apb_vif.mon.rst_n) begin
        open    = null;
        irq_was = 0;
        continue;
      end

      if (env.apb_vif.mon.psel && !env.apb_vif.mon.penable) begin
        open       = new();
        open.setup = apb_clock;
        open.write = env.apb_vif.mon.pwrite;
        open.addr  = env.apb_vif.mon.paddr;
      end
      if (env.apb_vif.mon.psel && env.apb_vif.mon.penable && env.apb_vif.mon.pready &&
          open != null) begin
        open.done   = apb_clock;
        open.slverr = env.apb_vif.mon.pslverr;
        apb_log.push_back(open);
        if (apb_log.size() > 4096) void'(apb_log.pop_front());
        open = null;
      end

      if (env.apb_vif.mon.irq !== irq_was) begin
        if (env.apb_vif.mon.irq === 1'b1) irq_rise.push_back(apb_clock);
        else irq_fall.push_back(apb_clock);
      end
      irq_was = env.apb_vif.mon.irq === 1'b1;
    end
  endtask

  // Port B reads: the first address of each ID since the last clear, and the
  // clocks from each address to the first beat of its burst
  task watch_b_pins();
    forever begin
      @(env.b_vif.mon);
      b_clock++;
      if (!env.b_vif.mon.rst_n) begin
        foreach (b_ar_clock[id]) b_ar_clock[id].delete();
        foreach (b_in_burst[id]) b_in_burst[id] = 0;
        continue;
      end

      if (env.b_vif.mon.arvalid && env.b_vif.mon.arready) begin
        int id = env.b_vif.mon.arid;
        b_ar_clock[id].push_back(b_clock);
        if (id < 2 && b_first_ar[id] < 0) b_first_ar[id] = b_clock;
      end

      if (env.b_vif.mon.rvalid && env.b_vif.mon.rready) begin
        int id = env.b_vif.mon.rid;
        if (!b_in_burst[id] && b_ar_clock[id].size() > 0) begin
          longint latency = b_clock - b_ar_clock[id].pop_front();
          if (id == 0 && b_first_ar[1] < 0) begin
            if (b_latency_first < 0) b_latency_first = latency;
            if (b_latency_min < 0 || latency < b_latency_min) b_latency_min = latency;
            if (latency > b_latency_max) b_latency_max = latency;
            b_bursts0++;
          end
        end
        b_in_burst[id] = !env.b_vif.mon.rlast;
        if (id == 0 && b_first_ar[1] < 0) begin
          b_last_beat0 = b_clock;
          b_beats0++;
        end
      end
    end
  endtask

  function void clear_b_log();
    b_first_ar      = '{-1, -1};
    b_last_beat0    = -1;
    b_beats0        = 0;
    b_bursts0       = 0;
    b_latency_min   = -1;
    b_latency_max   = -1;
    b_latency_first = -1;
  endfunction

  function hd_tb_apb_event pin_access(hd_tb_reg_e name);
    bit [11:0] addr = hd_tb_regs::offset(name);
    for (int i = apb_log.size() - 1; i >= 0; i--) if (apb_log[i].addr == addr) return apb_log[i];
    return null;
  endfunction

  function longint first_after(const ref longint clocks[$], input longint after);
    foreach (clocks[i]) if (clocks[i] > after) return clocks[i];
    return -1;
  endfunction

  // ===========================================================================
  // Validation of every field rule
  // ===========================================================================

  // Back to a running queue after a descriptor that got no entry
  task recover();
    env.init();
    env.regs.write(REG_IRQ_ENABLE, irq_mask(1, 1, 0));
  endtask

  // Submits one descriptor that breaks a rule and waits for its REFUSED
  // entry, at most bound clocks after the access clock of the SUBMIT. A
  // descriptor that gets no entry is reported and the encoder is reset.
  task refuse_within(hd_tb_job job, int reason, int bound);
    hd_tb_entry     entry;
    hd_tb_status    status;
    hd_tb_apb_event submit, seen;
    bit      [31:0] data;
    bit      [31:0] state;
    bit             valid = 0;
    longint         start;
    int             reads = env.a_slave.read_bursts + env.b_slave.read_bursts;
    int             writes = env.a_slave.write_bursts + env.b_slave.write_bursts;

    job.expect_result = ResRefused;
    job.expect_flags  = reason;
    env.regs.write(REG_IRQ_STATUS, 32'hf);
    env.submit(job, entry);
    if (entry.expected.result != ResRefused || entry.expected.flags != reason)
      hd_tb_report::error($sformatf("%s: model gives result %0d reason 0x%02h, table 0x%02h",
                                    job.name, entry.expected.result, entry.expected.flags, reason));
    env.wait_cycles(1);
    submit = pin_access(REG_SUBMIT);
    if (submit == null) begin
      hd_tb_report::error({job.name, ": SUBMIT not seen at the pins"});
      return;
    end
    start = submit.done;

    while (!valid && apb_clock - start <= bound) begin
      env.regs.read(REG_STAT_INFO, data);
      valid = hd_tb_regs::field(F_STAT_VALID, data) != 0;
    end
    if (!valid) begin
      env.regs.read(REG_STATE, state);
      hd_tb_report::error($sformatf(
                          "%s: no status entry within %0d clocks of the SUBMIT (reason 0x%02h expected, STATE 0x%08h)",
                          job.name, bound, reason, state));
      recover();
      return;
    end

    env.wait_cycles(1);
    seen = pin_access(REG_STAT_INFO);
    hd_tb_report::info($sformatf("%s: entry seen by the read set up %0d clocks after the SUBMIT, bound %0d",
                                 job.name, seen.setup - start, bound));
    if (seen.setup - start > bound)
      hd_tb_report::error($sformatf("%s: entry seen %0d clocks after the SUBMIT, bound %0d", job.name,
                                    seen.setup - start, bound));

    env.regs.read(REG_IRQ_STATUS, data);
    if ((data & irq_mask(1, 1, 1, 1)) != irq_mask(1, 1, 0))
      hd_tb_report::error($sformatf("%s: IRQ_STATUS 0x%08h after the refusal", job.name, data));
    env.pop_status(status);
    env.scoreboard.complete(status);
    if (env.a_slave.read_bursts + env.b_slave.read_bursts != reads ||
        env.a_slave.write_bursts + env.b_slave.write_bursts != writes)
      hd_tb_report::error({job.name, ": AXI traffic from a refused descriptor"});
    env.regs.write(REG_IRQ_STATUS, 32'hf);
  endtask

  // The descriptor of the failing case: one 16 x 16 tile at the origin,
  // 8-bit unsigned, one level, 8 x 8 blocks, guard 2, precincts 0xFF
  function hd_tb_job plain_job(string name);
    hd_tb_job job = lossless_job(name, 1, 8, 0, 1, 3, 3);
    hd_tb_job jobs[$];
    one_tile(job, 0, 0, 16, 16);
    env.gen.place_image(job, env.gen.make_image(job, IMG_SMOOTH), env.mem);
    env.gen.expand(job, jobs);
    return jobs[0];
  endfunction

  function hd_tb_job named(hd_tb_job job, string name);
    job.name = name;
    return job;
  endfunction

  // Descriptors of one or more broken rules, each with the code of the first
  // rule of the table that it breaks
  function void field_cases(ref hd_tb_job jobs[$], ref int reasons[$]);
    hd_tb_job job;
    int       over = env.limits.levels_max + 1;

    // component count, with every other field legal
    for (int count = 5; count <= 7; count++) begin
      job = plain_job($sformatf("components_%0d", count));
      job.ncomp = count;
      for (int c = 1; c < 4; c++) begin
        env.gen.set_comp(job, c, 8, 0, 1, 3, 3);
        job.comp[c].base   = job.comp[0].base;
        job.comp[c].stride = job.comp[0].stride;
      end
      jobs.push_back(job);
      reasons.push_back(1);
    end
    job = plain_job("components_0");
    job.ncomp = 0;
    jobs.push_back(job);
    reasons.push_back(1);
    job = named(refusal_job(11), "components_5_nodes");
    job.ncomp = 5;
    jobs.push_back(job);
    reasons.push_back(1);

    // precision
    job = plain_job("precision_0");
    job.comp[0].precision = 0;
    jobs.push_back(job);
    reasons.push_back(2);
    job = plain_job("precision_17");
    job.comp[0].precision = 17;
    jobs.push_back(job);
    reasons.push_back(2);
    job = plain_job("precision_31");
    job.comp[0].precision = 31;
    jobs.push_back(job);
    reasons.push_back(2);
    job = named(refusal_job(11), "precision_17_nodes");
    job.comp[3].precision = 17;
    jobs.push_back(job);
    reasons.push_back(2);

    // levels above the build's largest count
    for (int levels = over; levels <= 7; levels++) begin
      job = plain_job($sformatf("levels_%0d", levels));
      job.comp[0].levels = levels;
      jobs.push_back(job);
      reasons.push_back(3);
    end
    job = named(refusal_job(10), "levels_7_blocks");
    job.comp[0].levels = 7;
    jobs.push_back(job);
    reasons.push_back(3);

    // code-block exponents
    job = plain_job("xcb_0");
    job.comp[0].xcb = 0;
    jobs.push_back(job);
    reasons.push_back(4);
    job = plain_job("xcb_1");
    job.comp[0].xcb = 1;
    jobs.push_back(job);
    reasons.push_back(4);
    job = plain_job("ycb_1");
    job.comp[0].ycb = 1;
    jobs.push_back(job);
    reasons.push_back(4);
    job = plain_job($sformatf("xcb_%0d", env.limits.cb_max_log2 + 1));
    job.comp[0].xcb = env.limits.cb_max_log2 + 1;
    jobs.push_back(job);
    reasons.push_back(4);
    job = plain_job("ycb_15");
    job.comp[0].ycb = 15;
    jobs.push_back(job);
    reasons.push_back(4);
    if (2 * env.limits.cb_max_log2 > 12) begin
      job = plain_job("xcb_ycb_13");
      job.comp[0].xcb = 7;
      job.comp[0].ycb = 6;
      jobs.push_back(job);
      reasons.push_back(4);
    end

    // guard bits
    job = plain_job("guard_0");
    job.comp[0].guard = 0;
    jobs.push_back(job);
    reasons.push_back(5);

    // geometry
    job = plain_job("geometry_empty");
    job.xsiz = job.xosiz;
    jobs.push_back(job);
    reasons.push_back(6);
    job = plain_job("geometry_column");
    job.tile_col = job.tiles_x;
    jobs.push_back(job);
    reasons.push_back(6);
    job = plain_job("geometry_grid");
    job.tiles_y = 2;
    jobs.push_back(job);
    reasons.push_back(6);
    job = plain_job("geometry_tile_origin");
    job.xosiz  = 4;
    job.xtosiz = 5;
    jobs.push_back(job);
    reasons.push_back(6);

    // tile size, MCT and precincts
    jobs.push_back(named(refusal_job(7), "tile_size"));
    reasons.push_back(7);
    jobs.push_back(named(refusal_job(8), "mct_one_component"));
    reasons.push_back(8);
    job = lossless_job("mct_precision", 3, 8, 0, 1, 3, 3);
    one_tile(job, 0, 0, 16, 16);
    job.mct = 1;
    job.comp[2].precision = 9;
    env.gen.place_image(job, env.gen.make_image(job, IMG_SMOOTH), env.mem);
    job.out_addr = env.gen.output_base;
    job.out_cap  = env.gen.output_span;
    jobs.push_back(job);
    reasons.push_back(8);
    job = plain_job("ppx_0");
    job.comp[0].ppx[1] = 0;
    jobs.push_back(job);
    reasons.push_back(9);
    job = plain_job("ppy_0");
    job.comp[0].ppy[1] = 0;
    jobs.push_back(job);
    reasons.push_back(9);
    job = plain_job("ppx_0_top");
    job.comp[0].levels = env.limits.levels_max;
    job.comp[0].ppx[env.limits.levels_max] = 0;
    jobs.push_back(job);
    reasons.push_back(9);

    // two rules broken, the first of the table reported
    job = plain_job("components_6_levels_7");
    job.ncomp = 6;
    job.comp[0].levels = 7;
    jobs.push_back(job);
    reasons.push_back(1);
    job = plain_job("levels_7_xcb_1");
    job.comp[0].levels = 7;
    job.comp[0].xcb = 1;
    jobs.push_back(job);
    reasons.push_back(3);
    job = plain_job("guard_0_tile_parts");
    job.comp[0].guard = 0;
    job.prog     = 3;
    job.tp_split = 1;
    jobs.push_back(job);
    reasons.push_back(5);
  endfunction

  // Rules that need the band walk or the work area
  function void walk_cases(ref hd_tb_job jobs[$], ref int reasons[$]);
    hd_tb_job job;
    jobs.push_back(named(refusal_job(10), "blocks"));
    reasons.push_back(10);
    jobs.push_back(named(refusal_job(11), "nodes"));
    reasons.push_back(11);
    jobs.push_back(named(refusal_job(12), "planes_mb"));
    reasons.push_back(12);
    job = plain_job("planes_shift");
    job.comp[0].precision = 16;
    job.comp[0].guard     = 7;
    job.comp[0].roi_shift = 31;
    jobs.push_back(job);
    reasons.push_back(12);
    jobs.push_back(named(refusal_job(13), "roi_shift_35"));
    reasons.push_back(13);
    job = plain_job("roi_shift_low");
    job.comp[0].roi_shift = 3;
    jobs.push_back(job);
    reasons.push_back(13);
    jobs.push_back(named(refusal_job(15), "tile_parts"));
    reasons.push_back(15);
    job = plain_job("layers_0");
    job.layers = 0;
    jobs.push_back(job);
    reasons.push_back(18);
    job = plain_job("layers_17");
    job.layers = 17;
    jobs.push_back(job);
    reasons.push_back(18);
    job = plain_job("budgets_falling");
    job.layers    = 2;
    job.budget[0] = 5000;
    job.budget[1] = 100;
    jobs.push_back(job);
    reasons.push_back(18);
    jobs.push_back(named(refusal_job(19), "step"));
    reasons.push_back(19);
  endfunction

  function int bound_of(int reason);
    return (reason <= 9) ? FieldClocks : WalkClocks;
  endfunction

  // Entries of a batch, each within limit clocks of the one before
  task collect_within(int count, int limit, string what);
    hd_tb_status status;
    longint      start = apb_clock;
    int          taken = 0;
    while (taken < count && apb_clock - start <= limit) begin
      env.pop_status(status);
      if (status.valid) begin
        env.scoreboard.complete(status);
        taken++;
        start = apb_clock;
      end else env.wait_cycles(64);
    end
    if (taken < count) begin
      hd_tb_report::error($sformatf("%s: %0d of %0d status entries, none for %0d clocks", what, taken,
                                    count, limit));
      recover();
    end
  endtask

  task test_validate_fields();
    hd_tb_job   jobs   [$];
    int         reasons[$];
    hd_tb_job   image  [$];
    hd_tb_job   base;
    hd_tb_job   legal;
    hd_tb_entry entry;
    hd_tb_image picture;

    // every case runs, so one hang does not hide the others
    hd_tb_report::stop_on_error = 0;
    recover();

    field_cases(jobs, reasons);
    walk_cases(jobs, reasons);
    foreach (jobs[i]) refuse_within(jobs[i], reasons[i], bound_of(reasons[i]));

    // a slot of 256 bytes holds no tile
    env.regs.write(REG_SLOT_SIZE, 256);
    env.model.set_work_area(env.work_base, 256);
    refuse_within(plain_job("slot_size"), 14, WalkClocks);
    env.set_work_area();

    // the second tile of an image with another precision, then a later tile
    // once the image has ended
    base = lossless_job("siz_change", 1, 8, 0, 1, 4, 4);
    env.gen.tiled(base, 16, 16, 2, 1);
    env.gen.place_image(base, env.gen.make_image(base, IMG_SMOOTH), env.mem);
    env.gen.expand(base, image);
    env.submit(image[0], entry);
    collect_within(1, TileClocks, "siz_change first tile");
    base = image[1].copy("siz_change.t1");
    base.comp[0].precision = 9;
    refuse_within(base, 16, WalkClocks);
    env.submit(image[1], entry);
    collect_within(1, TileClocks, "siz_change last tile");
    refuse_within(image[1].copy("no_main"), 17, WalkClocks);

    // descriptors behind and between refusals of the component count
    jobs.delete();
    jobs.push_back(plain_job("components_6_first"));
    jobs[0].ncomp = 6;
    move_to_column(jobs[0], 1);
    jobs.push_back(single_job("after_components_0", 24, 20));
    jobs.push_back(plain_job("levels_7_between"));
    jobs[2].comp[0].levels = 7;
    move_to_column(jobs[2], 2);
    jobs.push_back(single_job("after_components_1", 20, 24));
    jobs.push_back(plain_job("components_7_last"));
    jobs[4].ncomp = 7;
    move_to_column(jobs[4], 3);
    foreach (jobs[i]) begin
      if (i % 2 == 0) begin
        jobs[i].expect_result = ResRefused;
        jobs[i].expect_flags  = (jobs[i].ncomp > 4) ? 1 : 3;
      end
      env.submit(jobs[i], entry);
    end
    collect_within(jobs.size(), TileClocks, "queue behind refusals");

    // a legal tile at the end, checked against the model and the decoders
    hd_tb_report::stop_on_error = 1;
    legal = lossless_job("legal", 3, 10, 0, 2, 4, 4);
    legal.mct = 1;
    one_tile(legal, 3, 5, 40, 24);
    picture = env.gen.make_image(legal, IMG_SMOOTH, 20.0);
    env.run_image(legal, picture);
  endtask

  // ===========================================================================
  // Interrupt clock against the cause bits
  // ===========================================================================

  // Reads one register back to back from one clock after the SUBMIT access
  // (plus lag) until the field is nonzero. Gives the setup clocks, relative
  // to that access, of the last read that missed and the first that saw it.
  task read_until(hd_tb_job job, hd_tb_reg_e name, int lag, output longint missed,
                  output longint seen, output longint submit_done);
    hd_tb_entry     entry;
    hd_tb_status    status;
    hd_tb_apb_event access;
    bit      [31:0] data;
    longint         first_log;
    int             found = -1;
    int             count = 0;
    bit             hit = 0;

    env.regs.write(REG_IRQ_STATUS, 32'hf);
    env.submit(job, entry);
    if (lag > 0) env.wait_cycles(lag);
    while (!hit && count < 2000) begin
      env.regs.read(name, data);
      count++;
      hit = (name == REG_STATE) ? hd_tb_regs::field(F_STATE_STATUS_COUNT, data) != 0 :
          (data & irq_mask(1, 0, 0)) != 0;
    end
    env.wait_cycles(2);
    access = pin_access(REG_SUBMIT);
    submit_done = access.done;
    missed = -1;
    seen = -1;
    if (!hit) return;

    // the reads are the last count accesses of the log
    first_log = apb_log.size() - count;
    seen = apb_log[apb_log.size()-1].setup - submit_done;
    if (count > 1) missed = apb_log[apb_log.size()-2].setup - submit_done;
    if (first_log < 0 || apb_log[apb_log.size()-1].addr != hd_tb_regs::offset(name))
      hd_tb_report::error("irq_clock: register reads not found in the pin log");
    env.pop_status(status);
    env.scoreboard.complete(status);
  endtask

  // irq must change one clock after the access clock of a write, so it is
  // first sampled with its new value two edges later.
  task write_and_check(hd_tb_reg_e name, bit [31:0] value, bit level, string what);
    hd_tb_apb_event access;
    longint         change;
    string          goes = "low";
    if (level) goes = "high";
    env.regs.write(name, value);
    env.wait_cycles(4);
    access = pin_access(name);
    change = level ? first_after(irq_rise, access.setup) : first_after(irq_fall, access.setup);
    if (change < 0) begin
      hd_tb_report::error({"irq_clock: irq does not go ", goes, " after ", what});
      return;
    end
    hd_tb_report::info($sformatf("irq_clock: %s, access clock %0d, irq %s from clock %0d", what,
                                 access.done, goes, change - 1));
    if (change - 1 - access.done != 1)
      hd_tb_report::error($sformatf("irq_clock: irq goes %s %0d clocks after the access clock of %s, expected 1",
                                    goes, change - 1 - access.done, what));
  endtask

  task test_irq_clock();
    hd_tb_job job = refusal_job(1);
    longint   missed   [4];
    longint   seen     [4];
    longint   submitted[4];
    longint   rise     [4];
    longint   set_clock[2];
    longint   unused;

    hd_tb_report::stop_on_error = 0;
    for (int run = 0; run < 4; run++) begin
      // the same stimulus from reset, so the entry falls in the same clock
      env.init();
      read_until(job, run < 2 ? REG_IRQ_STATUS : REG_STATE, run % 2, missed[run], seen[run],
                 submitted[run]);
      rise[run] = first_after(irq_rise, submitted[run]) - submitted[run];
      hd_tb_report::info($sformatf(
                         "irq_clock run %0d: %s read set up at clock %0d missed, at %0d seen, irq high from clock %0d",
                         run, run < 2 ? "IRQ_STATUS" : "STATE", missed[run], seen[run], rise[run] - 1));
      if (seen[run] < 0) begin
        hd_tb_report::error($sformatf("irq_clock run %0d: no status entry", run));
        return;
      end
    end

    // An entry written in clock E is seen by a read set up after E, so E
    // lies from the last missing setup clock to one before the first seeing
    // one. Reads two clocks apart at both parities leave one clock.
    for (int pair = 0; pair < 2; pair++) begin
      longint lo = (missed[2*pair] > missed[2*pair+1]) ? missed[2*pair] : missed[2*pair+1];
      longint hi = (seen[2*pair] < seen[2*pair+1]) ? seen[2*pair] - 1 : seen[2*pair+1] - 1;
      if (lo != hi) begin
        hd_tb_report::error($sformatf("irq_clock: %s set between clocks %0d and %0d, not resolved",
                                      pair == 0 ? "DONE" : "the entry", lo, hi));
        return;
      end
      set_clock[pair] = lo;
    end
    if (rise[0] != rise[1] || rise[1] != rise[2] || rise[2] != rise[3])
      hd_tb_report::error($sformatf("irq_clock: irq rises at clocks %0d, %0d, %0d and %0d of four equal runs",
                                    rise[0], rise[1], rise[2], rise[3]));
    hd_tb_report::info($sformatf(
                       "irq_clock: entry written in clock %0d and DONE set in clock %0d after the SUBMIT access, irq high from clock %0d",
                       set_clock[1], set_clock[0], rise[0] - 1));
    if (set_clock[0] != set_clock[1])
      hd_tb_report::error($sformatf("irq_clock: DONE set in clock %0d, entry written in clock %0d",
                                    set_clock[0], set_clock[1]));
    if (rise[0] - 1 - set_clock[0] != 1)
      hd_tb_report::error($sformatf(
                          "irq_clock: irq rises %0d clocks after IRQ_STATUS.DONE is set (clock %0d after the SUBMIT access), expected 1",
                          rise[0] - 1 - set_clock[0], set_clock[0]));

    // clearing writes, one run for the cause and one for its enable
    env.init();
    read_until(job, REG_IRQ_STATUS, 0, unused, unused, unused);
    write_and_check(REG_IRQ_STATUS, irq_mask(1, 1, 1, 1), 0, "the IRQ_STATUS clear");
    env.init();
    read_until(job, REG_IRQ_STATUS, 0, unused, unused, unused);
    write_and_check(REG_IRQ_ENABLE, 0, 0, "the IRQ_ENABLE write of zero");
    write_and_check(REG_IRQ_ENABLE, irq_mask(1, 0, 0), 1, "the IRQ_ENABLE write of DONE");
    write_and_check(REG_IRQ_STATUS, irq_mask(1, 1, 1, 1), 0, "the IRQ_STATUS clear");
  endtask

  // ===========================================================================
  // Rate-stage clocks against the bound of the specification
  // ===========================================================================

  // C of the rate stage for a tile whose layers have no budget, from the
  // model's pass counts and precincts
  function longint rate_bound(hd_model_pkg::hd_model_tile tile, hd_tb_job job, int latency,
                              output string note);
    longint passes = 0;
    longint bound;
    longint sweep;
    longint blocks = tile.blocks.size();
    bit     cached;
    int     per_clock;
    foreach (tile.blocks[k]) passes += tile.blocks[k].passes;
    cached    = passes <= PassCache;
    per_clock = cached ? 4 : 2;
    bound     = 2 * latency + 16 * blocks + (cached ? (passes + 1) / 2 : 0);
    note      = $sformatf("N %0d, Q %0d, L %0d, %s the pass cache", blocks, passes, latency,
                          cached ? "within" : "beyond");
    for (int l = 0; l < job.layers; l++) begin
      if (job.budget[l] != 0)
        hd_tb_report::error({job.name, ": the rate bound is computed for layers without a budget only"});
      sweep = 40 + (cached ? 0 : latency);
      for (int c = 0; c < job.ncomp; c++)
      for (int r = 0; r <= job.comp[c].levels; r++)
      for (int p = 0; p < tile.precincts[c][r].size(); p++) begin
        hd_model_pkg::hd_model_precinct precinct = tile.precincts[c][r][p];
        longint packet = 8 + 2 * precinct.bands;
        for (int b = 0; b < precinct.bands; b++)
        for (int i = 0; i < precinct.blocks[b].size(); i++) begin
          hd_model_pkg::hd_model_block block = tile.blocks[precinct.blocks[b][i]];
          int left = block.passes - ((l == 0) ? 0 : block.layer_end[l-1]);
          int segments = (block.style & 6'h05) ? 2 : 1;
          packet += 6 + segments * ((left + per_clock - 1) / per_clock);
        end
        sweep += packet;
      end
      bound += 100 + sweep;
      note = {note, $sformatf(", S_%0d %0d", l, sweep)};
    end
    return bound;
  endfunction


  // The memory model counts its latency from the handshake edge to the edge
  // at which it drives the first beat, one less than the clocks seen at the
  // ports.
  function void set_port_latency(int latency);
    env.dram_cfg.read_latency = latency - 1;
    env.dram_cfg.read_jitter  = 0;
    env.dram_cfg.reorder      = 0;
  endfunction

  function longint tile_passes(hd_model_pkg::hd_model_tile tile);
    longint passes = 0;
    foreach (tile.blocks[k]) passes += tile.blocks[k].passes;
    return passes;
  endfunction

  // Port interval of the tile just run, from its first ID 0 read to its first
  // ID 1 read, held to C + slack. Gives -1 when either read is missing. A
  // miss of the bound does not end the run, so every tile of a sweep reports.
  function longint check_interval(string name, longint bound, int latency, longint slack,
                                  string note);
    longint stage = b_first_ar[1] - b_first_ar[0];
    if (b_first_ar[0] < 0 || b_first_ar[1] < 0) begin
      hd_tb_report::error({name, ": no pass-table read of the rate or the packet stage"});
      return -1;
    end
    hd_tb_report::info($sformatf(
                       "%s: %0d pass-table bursts, %0d beats in %0d clocks, read latency %0d to %0d clocks",
                       name, b_bursts0, b_beats0, b_last_beat0 - b_first_ar[0] + 1, b_latency_min,
                       b_latency_max));
    if (b_latency_first != latency || b_latency_min < latency)
      hd_tb_report::error($sformatf("%s: memory answered after %0d to %0d clocks, not %0d", name,
                                    b_latency_min, b_latency_max, latency));
    hd_tb_report::info($sformatf(
                       "%s: interval %0d clocks, bound C + %0d = %0d, interval - %0d = %0d against C = %0d (%s)",
                       name, stage, slack, bound + slack, slack, stage - slack, bound, note));
    if (stage > bound + slack)
      hd_tb_report::late_error($sformatf(
                          "%s: %0d clocks from the first ID 0 read to the first ID 1 read, above C + %0d = %0d (C %0d, %s)",
                          name, stage, slack, bound + slack, bound, note));
    return stage;
  endfunction

  // ---------------------------------------------------------------------------
  // 32 x 32 tile at the longest latency
  // ---------------------------------------------------------------------------

  task test_rate_read_bound();
    hd_tb_job   job = lossless_job("rate_bound", 1, 16, 0, 0, 2, 2);
    hd_tb_image picture;
    longint     bound;
    string      note;

    set_port_latency(PortLatency);
    env.init();

    job.comp[0].guard     = 3;
    job.comp[0].roi_shift = 19;
    job.roi_enable        = 4'b0001;
    job.roi_rect[0]       = '{0, 0, 32, 16};
    one_tile(job, 0, 0, 32, 32);
    picture = env.gen.make_image(job, IMG_NOISE);
    clear_b_log();
    env.run_image(job, picture);

    bound = rate_bound(env.model.model.tile, job, PortLatency, note);
    hd_tb_report::info($sformatf(
                       "rate_read_bound: first ID 0 read at %0d, last ID 0 beat at %0d, first ID 1 read at %0d",
                       b_first_ar[0], b_last_beat0, b_first_ar[1]));
    void'(check_interval("rate_read_bound", bound, PortLatency, PacketLoad, note));
  endtask

  // ---------------------------------------------------------------------------
  // Many small blocks at a short latency
  // ---------------------------------------------------------------------------

  // A 1 x 8 column of four components and five levels gives sixteen blocks
  // of a few passes each, so the pass-table load is most of the stage.
  task test_rate_load_short();
    hd_tb_job                   job = lossless_job("rate_load_short", 4, 8, 0, 5, 2, 2);
    hd_tb_image                 picture;
    hd_model_pkg::hd_model_tile tile;
    longint                     bound;
    longint                     passes;
    string                      note;

    set_port_latency(ShortLatency);
    env.init();

    one_tile(job, 0, 0, 1, 8);
    picture = env.gen.make_image(job, IMG_ZERO);
    for (int c = 0; c < job.ncomp; c++)
    for (int y = 0; y < 8; y++) picture.samples[c][y] = (y % 2 == 1) ? 255 : 0;
    clear_b_log();
    env.run_image(job, picture);

    tile   = env.model.model.tile;
    passes = tile_passes(tile);
    if (tile.blocks.size() != 16 || passes != 88)
      hd_tb_report::error($sformatf("rate_load_short: the model's tile has %0d blocks and %0d passes, not 16 and 88",
                                    tile.blocks.size(), passes));
    bound = rate_bound(tile, job, ShortLatency, note);
    void'(check_interval("rate_load_short", bound, ShortLatency, PacketLoad, note));
  endtask

  // ---------------------------------------------------------------------------
  // Random small tiles, one at a time
  // ---------------------------------------------------------------------------

  // Tile i draws from its own generator, so +first=i +tiles=1 gives the same
  // tile alone, at any latency. The latency is part of the name only, so
  // that runs of one seed side by side write their codestreams to files of
  // their own. Layers carry no budget, so C can be computed. Narrow tiles
  // and single layers are favoured because their bound leaves the least
  // room for the pass-table load.
  function hd_tb_job sweep_tile(int index, int latency, output hd_tb_image image);
    hd_tb_rand rng = new(64'd6151 * seed + index);
    hd_tb_job  base_job = new($sformatf("bound%0d_%0d_l%0d", seed, index, latency));
    hd_tb_job  jobs[$];
    int        precision = rng.range(1, 16);
    bit        is_signed = rng.chance(30);
    int        width = rng.chance(40) ? rng.range(1, 8) : rng.range(1, SweepSide);
    int        height = rng.chance(40) ? rng.range(1, 8) : rng.range(1, SweepSide);
    int        block_max = (env.limits.cb_max_log2 < 4) ? env.limits.cb_max_log2 : 4;

    // components
    base_job.ncomp = rng.range(1, 4);
    base_job.mct   = base_job.ncomp >= 3 && rng.chance(40);
    for (int c = 0; c < base_job.ncomp; c++) begin
      env.gen.set_comp(base_job, c, precision, is_signed, rng.range(0, env.limits.levels_max),
                       rng.range(2, block_max), rng.range(2, block_max));
      base_job.comp[c].guard = rng.range(1, 3);
      base_job.comp[c].style = rng.chance(40) ? 0 : rng.range(1, 63);
      if (rng.chance(30))
        for (int r = 0; r < 6; r++) begin
          base_job.comp[c].ppx[r] = rng.range(r == 0 ? 0 : 1, 5);
          base_job.comp[c].ppy[r] = rng.range(r == 0 ? 0 : 1, 5);
        end
    end
    if (base_job.mct)
      for (int c = 1; c < 3; c++) base_job.comp[c].levels = base_job.comp[0].levels;

    // packets and layers
    base_job.prog     = rng.range(0, 4);
    base_job.sop      = rng.chance(25);
    base_job.eph      = rng.chance(25);
    base_job.tp_split = base_job.prog != 3 && rng.chance(25);
    base_job.layers   = rng.chance(70) ? 1 : rng.range(2, 4);
    one_tile(base_job, rng.range(0, 40), rng.range(0, 40), width, height);

    // image
    image = new(base_job.xosiz, base_job.yosiz, width, height, base_job.ncomp);
    for (int c = 0; c < base_job.ncomp; c++) begin
      image.precision[c] = base_job.comp[c].precision;
      image.is_signed[c] = base_job.comp[c].is_signed;
    end
    image.noise = real'(rng.range(0, 64));
    image.generate_kind(hd_tb_image_kind_e'(rng.range(0, 4)), rng);
    env.gen.place_image(base_job, image, env.mem);
    env.gen.expand(base_job, jobs);
    return jobs[0];
  endfunction

  function string sweep_text(hd_tb_job job, hd_tb_image image);
    string text = $sformatf("%0dx%0d at (%0d,%0d) %s, %0d layer(s), prog %0d, mct %0d", image.width,
                            image.height, image.x0, image.y0, image.kind.name(), job.layers,
                            job.prog, job.mct);
    for (int c = 0; c < job.ncomp; c++)
      text = {text, $sformatf(", c%0d %0d bits lv %0d cb %0dx%0d style %02h g %0d", c,
                              job.comp[c].precision, job.comp[c].levels, job.comp[c].xcb,
                              job.comp[c].ycb, job.comp[c].style, job.comp[c].guard)};
    return text;
  endfunction

  task test_rate_bound_sweep();
    int     first = 0;
    int     count = 10;
    int     latency = ShortLatency;
    int     measured = 0;
    int     refused = 0;
    int     beyond = 0;
    int     over = 0;
    longint worst = 0;
    string  worst_tile = "none";

    void'($value$plusargs("first=%d", first));
    void'($value$plusargs("tiles=%d", count));
    void'($value$plusargs("latency=%d", latency));
    if (latency < 1 || latency > PortLatency) begin
      hd_tb_report::error($sformatf("rate_bound_sweep: latency %0d outside 1 to %0d", latency,
                                    PortLatency));
      return;
    end
    set_port_latency(latency);
    env.init();

    for (int i = first; i < first + count; i++) begin
      hd_tb_image image;
      hd_tb_job   job = sweep_tile(i, latency, image);
      hd_tb_job   jobs   [$];
      hd_tb_entry entries[$];
      longint     bound;
      longint     stage;
      string      note;
      string      name = $sformatf("rate_bound_sweep seed %0d tile %0d (%s)", seed, i, job.name);

      jobs.push_back(job);
      hd_tb_report::info({name, ": ", sweep_text(job, image)});
      clear_b_log();
      env.run_jobs(jobs, entries);
      if (entries[0].expected.result != 0) begin
        refused++;
        hd_tb_report::info($sformatf("%s: refused by the model, result 0x%02h flags 0x%02h", name,
                                     entries[0].expected.result, entries[0].expected.flags));
        continue;
      end
      env.scoreboard.decode_image(job.name, image, entries);

      bound = rate_bound(env.model.model.tile, job, latency, note);
      if (tile_passes(env.model.model.tile) > PassCache) beyond++;
      stage = check_interval(name, bound, latency, PacketLoad, note);
      if (stage < 0) continue;
      measured++;
      if (stage > bound + PacketLoad) over++;
      if (measured == 1 || stage - bound > worst) begin
        worst      = stage - bound;
        worst_tile = $sformatf("tile %0d", i);
      end
    end

    hd_tb_report::info($sformatf(
                       "RATE_SWEEP seed %0d L %0d tiles %0d..%0d: measured %0d (%0d beyond the cache), refused %0d, above C + %0d %0d, largest interval - C %0d (%s)",
                       seed, latency, first, first + count - 1, measured, beyond, refused,
                       PacketLoad, over, worst, worst_tile));
  endtask

  // ---------------------------------------------------------------------------
  // Packet job load behind a front descriptor load
  // ---------------------------------------------------------------------------

  function hd_tb_job front_tile(string name, output hd_tb_image picture);
    hd_tb_job job = lossless_job(name, 1, 8, 0, 2, 2, 2);
    one_tile(job, 0, 0, 16, 16);
    picture = env.gen.make_image(job, IMG_SMOOTH, 8.0);
    env.gen.place_image(job, picture, env.mem);
    return job;
  endfunction

  // The first tile runs alone to give its interval and its rate end (the
  // interval less the packet job load) counted from its SUBMIT. Each later
  // run repeats it from reset and ends the access of a second SUBMIT at a set
  // offset before that rate end, so that the loader may be reading the
  // second descriptor when the rate stage ends. +front_step=N scans every
  // Nth offset from FrontOffsetMin to FrontOffsetMax instead of the list.
  task test_rate_front_load();
    hd_tb_job       base;
    hd_tb_job       jobs[$];
    hd_tb_entry     entry;
    hd_tb_entry     decoded[$];
    hd_tb_image     picture;
    hd_tb_apb_event submit;
    int             latency = ShortLatency;
    int             step = 0;
    int             offsets[$];
    longint         access;
    longint         bound;
    longint         alone;
    longint         first_read;
    longint         rate_end;
    longint         longest = -1;
    longint         longest_offset;
    string          note;

    void'($value$plusargs("latency=%d", latency));
    void'($value$plusargs("front_step=%d", step));
    if (step > 0)
      for (int offset = FrontOffsetMin; offset <= FrontOffsetMax; offset += step)
        offsets.push_back(offset);
    else foreach (FrontOffsets[i]) offsets.push_back(FrontOffsets[i]);
    set_port_latency(latency);
    env.init();
    base = front_tile("front_load", picture);
    env.gen.expand(base, jobs);
    clear_b_log();
    env.submit(jobs[0], entry);
    env.wait_cycles(1);
    submit = pin_access(REG_SUBMIT);
    env.collect();
    decoded.push_back(entry);
    env.scoreboard.decode_image("front_load_alone", picture, decoded);
    bound = rate_bound(env.model.model.tile, jobs[0], latency, note);
    alone = check_interval("rate_front_load alone", bound, latency, PacketLoad, note);
    if (alone < 0) return;
    first_read = b_first_ar[0] - submit.done;
    rate_end   = first_read + alone - PacketLoad;
    access     = submit.done - submit.setup;

    foreach (offsets[k]) begin
      int         offset = offsets[k];
      hd_tb_job   pair[$];
      hd_tb_entry first;
      hd_tb_entry second;
      longint     start;
      longint     stage;
      string      name = $sformatf("rate_front_load offset %0d", offset);

      env.init();
      env.gen.expand(base, pair);
      env.gen.expand(base, pair);
      pair[1].name = "front_load.second";
      clear_b_log();
      env.submit(pair[0], first);
      env.wait_cycles(1);
      submit = pin_access(REG_SUBMIT);
      start  = submit.done;
      env.regs.stage(pair[1]);

      // the access of a SUBMIT lasts while the descriptor is copied
      if (apb_clock >= start + rate_end - offset - access) begin
        hd_tb_report::error($sformatf("%s: the second SUBMIT could not be placed, staging ended %0d clocks after the first SUBMIT",
                                      name, apb_clock - start));
        env.collect();
        continue;
      end
      while (apb_clock < start + rate_end - offset - access) env.wait_cycles(1);
      second = env.expect_job(pair[1]);
      env.regs.write(REG_SUBMIT, 1);
      env.wait_cycles(1);
      submit = pin_access(REG_SUBMIT);
      env.collect();

      if (b_first_ar[0] - start != first_read)
        hd_tb_report::error($sformatf("%s: first ID 0 read %0d clocks after the SUBMIT, %0d when alone",
                                      name, b_first_ar[0] - start, first_read));
      stage = check_interval(name, bound, latency, PacketLoad + FrontWait, note);
      hd_tb_report::info($sformatf(
                         "%s: second SUBMIT access %0d clocks before the rate end, first ID 1 read %0d clocks later than alone",
                         name, start + rate_end - submit.done, stage - alone));
      if (stage - alone > longest) begin
        longest        = stage - alone;
        longest_offset = start + rate_end - submit.done;
      end
      if (k == offsets.size() - 1) begin
        decoded[0] = first;
        env.scoreboard.decode_image("front_load_first", picture, decoded);
        decoded[0] = second;
        env.scoreboard.decode_image("front_load_second", picture, decoded);
      end
    end

    hd_tb_report::info($sformatf(
                       "RATE_FRONT_LOAD L %0d: interval alone %0d, C %0d, longest delay %0d clocks with the second SUBMIT %0d clocks before the rate end, bound C + %0d = %0d",
                       latency, alone, bound, longest, longest_offset, PacketLoad + FrontWait,
                       bound + PacketLoad + FrontWait));
    if (longest <= 0)
      hd_tb_report::error("rate_front_load: no offset delayed the packet stage, the front load was not timed");
  endtask
endclass
