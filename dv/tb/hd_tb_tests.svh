// =============================================================================
// hd_tb_tests.svh
// Directed and random top-level tests
// =============================================================================

typedef class hd_tb_tests_ctrl;

class hd_tb_tests;
  hd_tb_env env;
  int       seed;

  function new(hd_tb_env env, int seed);
    this.env  = env;
    this.seed = seed;
  endfunction

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function hd_tb_job lossless_job(string name, int ncomp, int precision, bit is_signed, int levels,
                                  int xcb, int ycb);
    hd_tb_job job = new(name);
    job.ncomp = ncomp;
    for (int c = 0; c < ncomp; c++)
    env.gen.set_comp(job, c, precision, is_signed, levels, xcb, ycb);
    return job;
  endfunction

  // Image of width x height at (x0, y0), one tile with its origin at the image origin
  function void one_tile(hd_tb_job job, int x0, int y0, int width, int height);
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

  task expect_field(hd_tb_reg_e name, hd_tb_field_e field, int value, string what);
    bit [31:0] data;
    env.regs.read(name, data);
    if (hd_tb_regs::field(field, data) != value)
      hd_tb_report::error($sformatf(
                          "%s: %s reads %0d, expected %0d",
                          what,
                          field.name(),
                          hd_tb_regs::field(
                              field, data
                          ),
                          value
                          ));
  endtask

  task expect_value(hd_tb_reg_e name, bit [31:0] value, string what, int word = 0);
    bit [31:0] data;
    bit        slverr;
    env.apb.read(hd_tb_regs::offset(name, word), data, slverr);
    if (slverr || data != value)
      hd_tb_report::error($sformatf(
                          "%s: %s[%0d] reads 0x%08h (PSLVERR %0d), expected 0x%08h",
                          what,
                          name.name(),
                          word,
                          data,
                          slverr,
                          value
                          ));
  endtask

  task random_images(string prefix, int count, int tile_max);
    hd_tb_job   base_jobs[$];
    hd_tb_image images   [$];
    env.gen.tile_max = tile_max;
    for (int i = 0; i < count; i++) begin
      hd_tb_job job = env.gen.random_template($sformatf("%s_%0d", prefix, i));
      hd_tb_image_kind_e kind = hd_tb_image_kind_e'(env.rng.range(0, 4));
      base_jobs.push_back(job);
      images.push_back(env.gen.make_image(job, kind, env.rng.range(0, 40)));
      hd_tb_report::info({"image ", job.describe(), " kind ", kind.name()});
    end
    env.run_images(base_jobs, images);
  endtask

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  task test_regs();
    bit [31:0] data;
    bit slverr;
    bit [31:0] words[DESC_WORDS];
    bit [11:0] unmapped[7] = '{12'h01c, 12'h038, 12'h03c, 12'h058, 12'h0fc, 12'h300, 12'hffc};

    env.init();
    expect_value(REG_ID, hd_tb_regs::mask(M_ID_VALUE), "reset");
    env.regs.read(REG_BUILD, data);
    if (hd_tb_regs::field(
            F_BUILD_VERSION, data
        ) != 1 || hd_tb_regs::field(
            F_BUILD_CODERS, data
        ) != 16 || hd_tb_regs::field(
            F_BUILD_CB_MAX_LOG2, data
        ) != 6 || hd_tb_regs::field(
            F_BUILD_LEVELS_MAX, data
        ) != 5)
      hd_tb_report::error($sformatf("BUILD reads 0x%08h for the default build", data));
    expect_value(REG_STATE, 0, "idle");
    expect_value(REG_STAT_INFO, 0, "empty status queue");
    expect_value(REG_STAT_BYTES, 0, "empty status queue");
    expect_value(REG_STAT_FLAGS, 0, "empty status queue");
    expect_value(REG_IRQ_STATUS, 0, "reset");

    // unmapped reads give zero, writes are ignored, no PSLVERR
    foreach (unmapped[i]) begin
      bit [11:0] addr = unmapped[i];
      env.apb.write(addr, 32'hdead_beef, slverr);
      if (slverr) hd_tb_report::error($sformatf("write to unmapped 0x%03h raised PSLVERR", addr));
      env.apb.read(addr, data, slverr);
      if (slverr || data != 0)
        hd_tb_report::error($sformatf("unmapped 0x%03h reads 0x%08h PSLVERR %0d", addr, data, slverr
                            ));
    end

    // read-only registers ignore writes
    env.regs.write(REG_ID, 32'h1234_5678);
    expect_value(REG_ID, hd_tb_regs::mask(M_ID_VALUE), "write to ID");
    env.regs.write(REG_STAT_INFO, 32'hffff_ffff);
    expect_value(REG_STAT_INFO, 0, "write to STAT_INFO");

    // staging words read back, partial strobes update only their bytes
    foreach (words[i]) begin
      words[i] = env.rng.next();
      env.apb.write(hd_tb_regs::offset(REG_DESC, i), words[i], slverr);
    end
    for (int i = 0; i < DESC_WORDS; i++) begin
      bit [ 3:0] strb = 4'(env.rng.next());
      bit [31:0] value = env.rng.next();
      env.apb.write(hd_tb_regs::offset(REG_DESC, i), value, slverr, strb);
      for (int b = 0; b < 4; b++) if (strb[b]) words[i][8*b+:8] = value[8*b+:8];
    end
    foreach (words[i]) expect_value(REG_DESC, words[i], "staging", i);
    env.regs.forget();
    env.regs.staged_known = 0;

    // work area and interrupt enables
    env.regs.write(REG_WORK_BASE, 32'h1234_5670);
    expect_value(REG_WORK_BASE, 32'h1234_5670, "WORK_BASE");
    env.regs.write(REG_SLOT_SIZE, 32'h0010_0000);
    expect_value(REG_SLOT_SIZE, 32'h0010_0000, "SLOT_SIZE");
    env.regs.write(REG_IRQ_ENABLE, 32'hf);
    expect_value(REG_IRQ_ENABLE, 32'hf, "IRQ_ENABLE");
    if (env.apb_vif.irq !== 1'b0) hd_tb_report::error("IRQ high with no cause pending");

    // commands other than ABORT are ignored while not halted
    env.regs.write(REG_CTRL, hd_tb_regs::mask(M_CTRL_RESUME));
    env.regs.write(REG_CTRL, hd_tb_regs::mask(M_CTRL_FLUSH));
    env.regs.write(REG_CTRL, hd_tb_regs::mask(M_CTRL_ABORT));
    expect_value(REG_STATE, 0, "commands while idle");
    expect_value(REG_IRQ_STATUS, 0, "commands while idle");

    // pop on an empty status queue
    env.regs.write(REG_STAT_POP, 1, 1);

    // performance counters
    env.regs.write(REG_PERF_CTRL, hd_tb_regs::mask(M_PERF_CLEAR));
    env.wait_cycles(100);
    env.regs.read(REG_PERF_CYCLES, data);
    if (data < 100 || data > 200) hd_tb_report::error($sformatf("PERF_CYCLES reads %0d", data));
    expect_value(REG_PERF_CODING, 0, "idle");
    expect_value(REG_PERF_TILES, 0, "idle");
  endtask

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  // An access in the first cycle after reset, then a submit in that cycle
  task test_reset_first_cycle();
    bit          [31:0] data;
    bit                 slverr;
    hd_tb_job           job = new("zero_staging");
    hd_tb_expect        none = new();

    env.reset();
    env.regs.read(REG_ID, data);
    if (data != hd_tb_regs::mask(M_ID_VALUE))
      hd_tb_report::error($sformatf("ID in the first cycle after reset reads 0x%08h", data));
    env.read_build();

    // staging is cleared by reset, so the submit is refused for components
    env.reset(3);
    env.apb.write(hd_tb_regs::offset(REG_SUBMIT), 1, slverr);
    if (slverr) hd_tb_report::error("SUBMIT in the first cycle after reset raised PSLVERR");
    job.expect_result = 1;
    job.expect_flags  = 1;
    void'(env.scoreboard.add(job, none, 0));
    env.collect();
    expect_value(REG_DESC, 0, "staging after reset", 10);
  endtask

  // Reset while a tile is moving data, then a full job afterwards
  task test_reset_mid();
    hd_tb_job job;
    hd_tb_job jobs[$];
    hd_tb_entry entry;
    bit [31:0] data;

    env.init();
    job = env.gen.random_template("before_reset");
    job.ncomp = 1;
    job.mct = 0;
    env.gen.single_tile(job, 64, 64);
    env.gen.place_image(job, env.gen.make_image(job, IMG_NOISE), env.mem);
    env.gen.expand(job, jobs);
    env.submit(jobs[0], entry);

    // reset once reads are moving, or after 5,000 cycles
    for (int i = 0; i < 5000 && env.a_slave.read_bursts <= 4; i++) env.wait_cycles(1);
    env.wait_cycles(env.rng.range(0, 200));
    hd_tb_report::info($sformatf(
                       "reset with %0d port A and %0d port B bursts open",
                       env.a_slave.outstanding(),
                       env.b_slave.outstanding()
                       ));
    env.reset(env.rng.range(1, 5));
    env.regs.read(REG_ID, data);
    if (data != hd_tb_regs::mask(M_ID_VALUE))
      hd_tb_report::error($sformatf("ID in the first cycle after reset reads 0x%08h", data));
    expect_value(REG_STATE, 0, "after reset");
    expect_value(REG_STAT_INFO, 0, "after reset");
    env.set_work_area();
    env.regs.write(REG_IRQ_ENABLE, hd_tb_regs::mask(M_IRQ_DONE));
    random_images("after_reset", 2, 32);
  endtask

  // ---------------------------------------------------------------------------
  // Refusals
  // ---------------------------------------------------------------------------

  task test_refuse();
    hd_tb_job jobs[$];
    hd_tb_entry entries[$];
    env.init();

    for (int reason = 1; reason <= 7; reason++) begin
      hd_tb_job job = lossless_job($sformatf("refuse_%0d", reason), 1, 8, 0, 1, 4, 4);
      one_tile(job, 0, 0, 16, 16);
      env.gen.expand(job, jobs);
      job = jobs[$];
      case (reason)
        1: job.ncomp = 0;
        2: job.comp[0].precision = 0;
        3: job.comp[0].levels = env.limits.levels_max + 1;
        4: job.comp[0].xcb = 1;
        5: job.comp[0].guard = 0;
        6: job.xsiz = job.xosiz;
        default: begin
          job.xsiz  = 1100;
          job.xtsiz = 1100;
        end
      endcase
      job.expect_result = 1;
      job.expect_flags  = reason;
    end
    env.run_jobs(jobs, entries);
  endtask

  // ---------------------------------------------------------------------------
  // Queue cases
  // ---------------------------------------------------------------------------

  // Fill the queue against a frozen DRAM, then check the concurrent cases
  task test_queue_full();
    hd_tb_job jobs[$];
    hd_tb_entry entries[$];
    hd_tb_job base_job;
    bit refused;
    bit [31:0] data;

    env.init();
    base_job = lossless_job("queue", 1, 8, 0, 1, 4, 4);
    env.gen.tiled(base_job, 16, 16, 3, 3);
    env.gen.place_image(base_job, env.gen.make_image(base_job, IMG_SMOOTH), env.mem);
    env.gen.expand(base_job, jobs);

    env.dram_cfg.frozen = 1;
    hd_tb_report::info("DRAM frozen, eight submits");
    for (int i = 0; i < 8; i++) begin
      void'(env.expect_job(jobs[i]));
      env.regs.submit(jobs[i], refused);
      if (refused) hd_tb_report::error($sformatf("submit %0d of 8 refused", i));
    end
    expect_field(REG_STATE, F_STATE_QUEUE_COUNT, 8, "eight queued");
    expect_field(REG_STATE, F_STATE_BUSY, 1, "eight queued");

    // full queue, busy work area, empty status queue
    env.regs.submit(jobs[8], refused);
    if (!refused) hd_tb_report::error("SUBMIT on a full queue did not raise PSLVERR");
    expect_field(REG_STATE, F_STATE_QUEUE_COUNT, 8, "after the refused submit");
    env.regs.write(REG_WORK_BASE, 32'h0, 1);
    env.regs.write(REG_SLOT_SIZE, 32'h0, 1);
    expect_value(REG_WORK_BASE, env.work_base, "WORK_BASE write while busy");
    expect_value(REG_SLOT_SIZE, env.slot_size, "SLOT_SIZE write while busy");
    env.regs.write(REG_STAT_POP, 1, 1);

    // staging writes are allowed while tiles are in flight
    env.regs.stage(jobs[8]);
    env.regs.read(REG_DESC, data);

    env.dram_cfg.frozen = 0;
    hd_tb_report::info("DRAM running");
    env.collect();
    env.regs.read(REG_IRQ_STATUS, data);
    if (!(data & hd_tb_regs::mask(M_IRQ_SPACE)))
      hd_tb_report::error($sformatf("IRQ_STATUS 0x%08h: SPACE not raised after a full queue", data
                          ));
    jobs = '{jobs[8]};
    env.run_jobs(jobs, entries);
  endtask

  // Nine tiles against eight status entries: the ninth waits until a pop
  task test_status_full();
    hd_tb_job jobs[$];
    hd_tb_entry entries[$];
    hd_tb_job base_job;
    bit refused;
    bit [31:0] state;
    int stable = 0;

    env.init();
    env.regs.write(REG_PERF_CTRL, hd_tb_regs::mask(M_PERF_CLEAR));
    base_job = lossless_job("status_full", 1, 8, 0, 1, 4, 4);
    env.gen.tiled(base_job, 16, 16, 3, 3);
    env.gen.place_image(base_job, env.gen.make_image(base_job, IMG_NOISE), env.mem);
    env.gen.expand(base_job, jobs);
    foreach (jobs[i]) begin
      void'(env.expect_job(jobs[i]));
      env.regs.submit(jobs[i], refused);
      if (refused) hd_tb_report::error($sformatf("submit %0d refused", i));
      env.wait_cycles(1);
      if (i == 7) begin
        // the queue must drain a slot before the ninth submit fits
        do begin
          env.wait_cycles(64);
          env.regs.read(REG_STATE, state);
        end while (hd_tb_regs::field(
            F_STATE_QUEUE_COUNT, state
        ) == 8);
      end
    end

    // nothing is popped until eight entries are held for a while
    hd_tb_report::info("nine submitted, waiting for eight entries");
    while (stable < 20) begin
      env.wait_cycles(256);
      env.regs.read(REG_STATE, state);
      if (hd_tb_regs::field(F_STATE_STATUS_COUNT, state) == 8) stable++;
      env.last_progress = env.cycle;
    end
    if (hd_tb_regs::field(F_STATE_QUEUE_COUNT, state) != 1)
      hd_tb_report::error($sformatf("STATE 0x%08h with the status queue full", state));
    env.collect();
    env.regs.read(REG_STATE, state);
    if (state != 0) hd_tb_report::error($sformatf("STATE 0x%08h after the last pop", state));
    env.regs.read(REG_PERF_TILES, state);
    if (state != 9) hd_tb_report::error($sformatf("PERF_TILES reads %0d after nine tiles", state));
  endtask

  // ABORT with tiles queued and in flight, FLUSH, then a clean tile
  task test_abort();
    hd_tb_job jobs[$];
    hd_tb_entry entries[$];
    hd_tb_job base_job;
    bit refused;
    bit [31:0] state;
    hd_tb_status status;

    env.init();
    base_job = lossless_job("abort", 1, 8, 0, 2, 4, 4);
    env.gen.tiled(base_job, 32, 32, 3, 1);
    env.gen.place_image(base_job, env.gen.make_image(base_job, IMG_SMOOTH), env.mem);
    env.gen.expand(base_job, jobs);

    env.dram_cfg.frozen = 1;
    foreach (jobs[i]) begin
      jobs[i].expect_result = 8;
      jobs[i].expect_flags  = -1;
      void'(env.expect_job(jobs[i]));
      env.regs.submit(jobs[i], refused);
    end
    env.wait_cycles(env.rng.range(10, 300));
    env.regs.write(REG_CTRL, hd_tb_regs::mask(M_CTRL_ABORT));
    env.wait_cycles(env.rng.range(0, 100));
    env.dram_cfg.frozen = 0;

    // aborted tiles report ABORTED, then the queue halts
    do begin
      env.wait_cycles(64);
      env.regs.read(REG_STATE, state);
      env.last_progress = env.cycle;
    end while (!hd_tb_regs::field(
        F_STATE_HALTED, state
    ) && env.cycle < env.max_cycles);
    if (hd_tb_regs::field(F_STATE_BUSY, state))
      hd_tb_report::error($sformatf("STATE 0x%08h: busy while halted", state));
    forever begin
      env.pop_status(status);
      if (!status.valid) break;
      env.scoreboard.complete(status);
    end
    if (env.a_monitor.open_count() + env.b_monitor.open_count() != 0)
      hd_tb_report::error("AXI bursts open after the abort completed");

    // queued descriptors are discarded without status
    env.regs.write(REG_CTRL, hd_tb_regs::mask(M_CTRL_ABORT));
    expect_field(REG_STATE, F_STATE_HALTED, 1, "ABORT while halted");
    env.regs.write(REG_CTRL, hd_tb_regs::mask(M_CTRL_FLUSH));
    env.wait_cycles(10);
    expect_value(REG_STATE, 0, "after FLUSH");
    expect_value(REG_STAT_INFO, 0, "after FLUSH");
    if (env.scoreboard.finished.size() == 0) hd_tb_report::error("no tile reported ABORTED");
    env.scoreboard.pending.delete();

    foreach (jobs[i]) begin
      jobs[i].expect_result = -1;
      jobs[i].expect_flags  = -1;
    end
    env.run_jobs(jobs, entries);
  endtask

  // ---------------------------------------------------------------------------
  // Design-review cases
  // ---------------------------------------------------------------------------

  // R1: a lone 1 at (1,0) of a 2x2 tile, one level
  task test_r1_2x2();
    hd_tb_job   job = lossless_job("r1_2x2", 1, 8, 0, 1, 2, 2);
    hd_tb_image image;
    env.init();
    one_tile(job, 0, 0, 2, 2);
    image = env.gen.make_image(job, IMG_ZERO);
    image.samples[0] = '{128, 129, 128, 128};
    env.run_image(job, image);
  endtask

  // R1: tile sizes from 1x1 to 8x8 at every level, on even and odd origins.
  // The default picks five sizes a level, always with 1x1, 8x8, 1x8 and 8x1,
  // and +r1_full runs all sixty-four.
  task test_r1_sweep();
    hd_tb_job   base_jobs                        [$];
    hd_tb_image images                           [$];
    bit         full = $test$plusargs("r1_full");
    env.init();
    for (int levels = 0; levels <= env.limits.levels_max; levels++) begin
      int sizes[$] = '{0, 63, 56, 7};
      if (full) begin
        for (int size = 1; size < 63; size++) if (size != 56 && size != 7) sizes.push_back(size);
      end else begin
        repeat (1) sizes.push_back(env.rng.range(1, 62));
      end
      foreach (sizes[i]) begin
        int width = 1 + sizes[i] % 8;
        int height = 1 + sizes[i] / 8;
        hd_tb_job job = lossless_job(
            $sformatf("r1_l%0d_%0dx%0d", levels, width, height), 1, 8, 0, levels, 2, 2
        );
        one_tile(job, env.rng.range(0, 9), env.rng.range(0, 9), width, height);
        base_jobs.push_back(job);
        images.push_back(env.gen.make_image(job, IMG_NOISE));
      end
    end
    env.run_images(base_jobs, images);
  endtask

  // R2: tiles of one image back to back through the queue
  task test_r2_back_to_back();
    hd_tb_job job = lossless_job("r2", 3, 8, 0, 3, 4, 4);
    env.init();
    job.mct = 1;
    env.gen.tiled(job, 32, 24, 2, 2);
    env.run_image(job, env.gen.make_image(job, IMG_SMOOTH, 10.0));
  endtask

  // R3: strict issue order, full-scale 16-bit noise, four tiles back to back
  task test_r3_in_order();
    hd_tb_job job = lossless_job("r3", 1, 16, 0, 3, 5, 5);
    env.init();
    env.dram_cfg.strict_order = 1;
    env.dram_cfg.read_latency = 100;
    env.gen.tiled(job, 64, 64, 2, 2);
    env.run_image(job, env.gen.make_image(job, IMG_NOISE));
  endtask

  // R4: odd offsets with 4x4 blocks
  task test_r4_odd_offsets();
    env.init();
    for (int i = 0; i < 3; i++) begin
      hd_tb_job job = lossless_job(
          $sformatf(
              "r4_%0d", i
          ),
          1,
          env.rng.range(
              4, 16
          ),
          env.rng.chance(
              30
          ),
          env.rng.range(
              1, env.limits.levels_max
          ),
          2,
          2
      );
      one_tile(job, 2 * env.rng.range(0, 50) + 1, 2 * env.rng.range(0, 50) + 1, env.rng.range(1, 40
               ), env.rng.range(1, 40));
      env.run_image(job, env.gen.make_image(job, hd_tb_image_kind_e'(env.rng.range(0, 4)), 30.0));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------

  // Error response on a source read, then RESUME with the next tile queued
  task test_error_response();
    hd_tb_job jobs[$];
    hd_tb_entry entries[$];
    hd_tb_job base_job;
    hd_tb_error_range_t range;
    bit [31:0] data;
    bit refused;

    env.init();
    env.regs.write(REG_IRQ_ENABLE, hd_tb_regs::mask(M_IRQ_DONE) | hd_tb_regs::mask(M_IRQ_HALTED));
    base_job = lossless_job("axi_error", 1, 8, 0, 2, 4, 4);
    env.gen.tiled(base_job, 32, 32, 2, 1);
    env.gen.place_image(base_job, env.gen.make_image(base_job, IMG_SMOOTH), env.mem);
    env.gen.expand(base_job, jobs);

    range.lo = base_job.comp[0].base;
    range.hi = base_job.comp[0].base + 16;
    range.on_write = 0;
    range.resp = env.rng.chance(50) ? 2'b10 : 2'b11;
    env.dram_cfg.errors.push_back(range);
    hd_tb_report::info($sformatf("read error on 0x%08h", range.lo));
    jobs[0].expect_result = 2;
    void'(env.expect_job(jobs[0]));
    env.regs.submit(jobs[0], refused);
    env.collect();

    expect_field(REG_STATE, F_STATE_HALTED, 1, "after the error");
    env.regs.read(REG_IRQ_STATUS, data);
    if (!(data & hd_tb_regs::mask(M_IRQ_HALTED)) || !(data & hd_tb_regs::mask(M_IRQ_ERROR)))
      hd_tb_report::error($sformatf("IRQ_STATUS reads 0x%08h after an error", data));
    if (env.apb_vif.irq !== 1'b1) hd_tb_report::error("IRQ low with HALTED pending and enabled");
    env.dram_cfg.errors.delete();
    env.regs.write(REG_IRQ_STATUS, 32'hf);
    env.regs.write(REG_CTRL, hd_tb_regs::mask(M_CTRL_RESUME));
    expect_field(REG_STATE, F_STATE_HALTED, 0, "after RESUME");
    if (env.apb_vif.irq !== 1'b0) hd_tb_report::error("IRQ high after every cause was cleared");

    // the first tile again, then the second
    jobs[0].expect_result = -1;
    env.run_jobs(jobs, entries);

    // an error response on the second tile's output write
    range.lo = jobs[1].out_addr;
    range.hi = jobs[1].out_addr + 16;
    range.on_write = 1;
    range.resp = env.rng.chance(50) ? 2'b10 : 2'b11;
    env.dram_cfg.errors.push_back(range);
    jobs[1].expect_result = 5;
    env.run_jobs(jobs, entries);
    expect_field(REG_STATE, F_STATE_HALTED, 1, "after the write error");
    env.dram_cfg.errors.delete();
    env.regs.write(REG_CTRL, hd_tb_regs::mask(M_CTRL_RESUME));
  endtask

  // ---------------------------------------------------------------------------
  // Random
  // ---------------------------------------------------------------------------

  task test_random();
    int tile_max = 32;
    void'($value$plusargs("tile_max=%d", tile_max));
    env.init();
    env.dram_cfg.randomize_knobs(env.rng);
    env.apb.gap_pct = env.rng.range(0, 30);
    hd_tb_report::info({"DRAM ", env.dram_cfg.describe()});
    random_images("rand", 3, tile_max);
  endtask

  task test_multi_tile();
    hd_tb_job job;
    env.init();
    env.dram_cfg.randomize_knobs(env.rng);
    job = env.gen.random_template("tiles");
    env.gen.tiled(job, env.rng.range(8, 40), env.rng.range(8, 40), env.rng.range(1, 3),
                  env.rng.range(1, 3));
    env.run_image(job, env.gen.make_image(job, IMG_SMOOTH, 20.0));
  endtask

  // Port B write stalls of thousands of clocks while the lanes keep coding
  task test_output_stall();
    hd_tb_job job = lossless_job("output_stall", 3, 10, 0, 3, 5, 5);
    env.init();
    env.dram_cfg.stall_port = "b";
    env.dram_cfg.stall_period = 6000;
    env.dram_cfg.stall_length = 4000;
    job.mct = 1;
    one_tile(job, 3, 1, 48, 40);
    env.run_image(job, env.gen.make_image(job, IMG_NOISE));
  endtask

  task test_images();
    env.init();
    for (int kind = 0; kind < 5; kind++) begin
      hd_tb_job job = lossless_job(
          $sformatf("image_%s", hd_tb_image_kind_e'(kind)), 3, env.rng.range(1, 16), 0, 2, 4, 4
      );
      job.mct = kind % 2;
      one_tile(job, 0, 0, 24, 16);
      env.run_image(job, env.gen.make_image(job, hd_tb_image_kind_e'(kind), 8.0));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Constrained random
  // ---------------------------------------------------------------------------

  // Places an image, expands it into tiles and gives each tile its own
  // coding changes, ROI and budgets
  function void prepare_image(hd_tb_random_job rj, string name, ref hd_tb_job jobs[$],
                              ref int first[$], ref string names[$], ref hd_tb_image images[$]);
    hd_tb_job   base = rj.make_template(name);
    hd_tb_job   own  [$];
    hd_tb_image image = env.gen.make_image(base, rj.kind, real'(rj.noise));
    env.gen.place_image(base, image, env.mem);
    env.gen.expand(base, own);
    foreach (own[t]) begin
      if (t > 0) rj.vary_tile(own[t]);
      rj.set_roi(own[t]);
    end
    if (rj.budget_kind != BUDGET_NONE) begin
      env.measure_full(own);
      foreach (own[t]) rj.set_budgets(own[t]);
    end
    hd_tb_report::info({"image ", name, ": ", rj.describe(), " | ", base.describe()});
    foreach (own[t]) begin
      hd_tb_report::info($sformatf(
                         "  tile %0d: prog %0d layers %0d sop %0d eph %0d tp %0d roi %h budgets %p",
                         own[t].tile_index(),
                         own[t].prog,
                         own[t].layers,
                         own[t].sop,
                         own[t].eph,
                         own[t].tp_split,
                         own[t].roi_enable,
                         own[t].budget
                         ));
    end
    first.push_back(jobs.size());
    names.push_back(name);
    images.push_back(image);
    foreach (own[t]) jobs.push_back(own[t]);
  endfunction

  // One randomize() call per image; all images through the queue at once
  task test_constrained();
    hd_tb_random_job rj = new(env.limits);
    hd_tb_job        jobs  [$];
    int              first [$];
    string           names [$];
    hd_tb_image      images[$];
    process          proc;
    int              count = 4;
    int              value;
    int              dist_seed;

    env.init();
    void'($value$plusargs("images=%d", count));
    if ($value$plusargs("tile_max=%d", value)) rj.tile_max = value;
    if ($value$plusargs("samples_max=%d", value)) rj.samples_max = value;
    if (env.rng.chance(50)) env.dram_cfg.randomize_knobs(env.rng);
    env.apb.gap_pct = env.rng.range(0, 20);
    hd_tb_report::info({"DRAM ", env.dram_cfg.describe()});
    // The simulator picks dist ranges from its global generator and solves
    // from the object's, so both take the seed. Without the $urandom seed
    // every +seed gave the same ranges; a negative +dist_seed leaves the
    // generator unseeded as before.
    rj.srandom(seed);
    proc = process::self();
    proc.srandom(seed);
    dist_seed = seed;
    void'($value$plusargs("dist_seed=%d", dist_seed));
    if (dist_seed >= 0) void'($urandom(dist_seed));
    for (int i = 0; i < count; i++) begin
      // the simulator's randomize() fails now and then on constraints that
      // hold; such an image is drawn again
      int tries = 1;
      while (!rj.randomize()) begin
        if (tries == 8) begin
          hd_tb_report::error($sformatf("randomize() failed %0d times for image %0d", tries, i));
          return;
        end
        tries++;
      end
      if (tries > 1) hd_tb_report::info($sformatf("image %0d randomized at try %0d", i, tries));
      prepare_image(rj, $sformatf("c%0d_%0d", seed, i), jobs, first, names, images);
    end
    env.run_prepared(jobs, first, names, images);
  endtask

  // ---------------------------------------------------------------------------
  // Corner cases of the requirements
  // ---------------------------------------------------------------------------

  // Band extent from the tile extent, level nb and band offset
  static function int band_extent(int t0, int t1, int nb, int offset);
    longint lo = (longint'(t0) - (longint'(offset) << (nb - 1)) + (longint'(1) << nb) - 1) >>> nb;
    longint hi = (longint'(t1) - (longint'(offset) << (nb - 1)) + (longint'(1) << nb) - 1) >>> nb;
    return int'(hi - lo);
  endfunction

  // Narrow tiles at odd origins over five levels: some high bands are one
  // sample wide and some hold nothing
  task test_corner_subbands();
    hd_tb_job   base_jobs[$];
    hd_tb_image images   [$];
    int         origins  [6] = '{1, 3, 7, 31, 33, 63};
    int         widths   [4] = '{1, 2, 3, 5};
    int         empty = 0;
    int         single = 0;
    env.init();
    for (int i = 0; i < 8; i++) begin
      int levels = env.limits.levels_max;
      int x0 = origins[env.rng.range(0, 5)];
      int y0 = origins[env.rng.range(0, 5)];
      int width = widths[i%4];
      int height = (i < 4) ? env.rng.range(1, 9) : widths[env.rng.range(0, 3)];
      hd_tb_job job = lossless_job($sformatf("subbands_%0d", i), 1, env.rng.range(4, 16),
                                   env.rng.chance(30), levels, 2, 2);
      one_tile(job, x0, y0, width, height);
      for (int nb = 1; nb <= levels; nb++) begin
        int wide = band_extent(x0, x0 + width, nb, 1);
        if (wide == 0) empty++;
        if (wide == 1) single++;
      end
      base_jobs.push_back(job);
      images.push_back(env.gen.make_image(job, IMG_NOISE));
    end
    if (empty == 0 || single == 0)
      hd_tb_report::error($sformatf(
                          "stimulus gives %0d empty and %0d one-wide high bands", empty, single));
    hd_tb_report::info($sformatf("%0d empty and %0d one-wide high bands", empty, single));
    env.run_images(base_jobs, images);
  endtask

  // A termination whose carry turns byte B into a stuffed 0xFF. Candidate
  // tiles are coded by a model of their own until one has that event, with
  // terminate-all first and the default style second.
  task test_corner_carry();
    hd_tb_job   base_jobs[$];
    hd_tb_image images   [$];
    env.init();
    for (int round = 0; round < 2; round++) begin
      bit found = 0;
      for (int attempt = 0; attempt < 1000 && !found; attempt++) begin
        hd_tb_job   job = lossless_job($sformatf("carry_%0d", round), 1, env.rng.range(6, 12), 0,
                                       env.rng.range(0, 2), 2, env.rng.range(2, 3));
        hd_tb_image image;
        hd_tb_job   probe_jobs[$];
        int         flushes_before = hd_model_pkg::hd_model_mq::carry_stuffed_flushes;
        job.comp[0].style = (round == 0) ? 6'h04 : 6'h00;
        one_tile(job, env.rng.range(0, 7), env.rng.range(0, 7), env.rng.range(4, 24),
                 env.rng.range(4, 24));
        image = env.gen.make_image(job, IMG_NOISE);
        env.gen.place_image(job, image, env.mem);
        env.gen.expand(job, probe_jobs);
        env.measure_full(probe_jobs);
        if (hd_model_pkg::hd_model_mq::carry_stuffed_flushes > flushes_before) begin
          found = 1;
          hd_tb_report::info($sformatf("carry into a stuffed 0xFF at termination after %0d tries",
                                       attempt + 1));
          base_jobs.push_back(job);
          images.push_back(image);
        end
      end
      if (!found) hd_tb_report::error($sformatf("no carry into a stuffed 0xFF found in round %0d", round));
    end
    env.run_images(base_jobs, images);
  endtask

  // Blocks with no one bit beside blocks that code every plane, at the
  // largest ROI shift the plane limit allows
  task test_corner_roi_planes();
    for (int round = 0; round < 2; round++) begin
      hd_tb_job   job = lossless_job($sformatf("roi_planes_%0d", round), 1, 16, 0,
                                     round == 0 ? 0 : 2, 3, 3);
      hd_tb_image image;
      hd_model_pkg::hd_model_tile tile;
      int         mb;
      int         silent = 0;
      int         full = 0;
      if (round == 0) env.init();

      // One guard bit, so the top plane of an extreme sample is coded
      job.comp[0].guard = 1;
      one_tile(job, 0, 0, 32, 16);
      image = env.gen.make_image(job, IMG_NOISE);
      for (int y = 0; y < 16; y++)
      for (int x = 0; x < 32; x++) begin
        if (x < 16) image.samples[0][y*32+x] = 32768;
        else if (x < 22 || (x + y) % 5 == 0) image.samples[0][y*32+x] = 0;
      end
      mb = hd_tb_random_job::largest_mb(job, 0);
      job.comp[0].roi_shift = (50 - mb > 31) ? 31 : 50 - mb;
      job.roi_enable = 4'b0001;
      job.roi_rect[0] = '{16, 0, 32, 16};
      hd_tb_report::info($sformatf("largest Mb %0d, ROI shift %0d", mb, job.comp[0].roi_shift));
      env.run_image(job, image);
      tile = env.model.model.tile;
      foreach (tile.blocks[k]) begin
        if (tile.blocks[k].passes == 0) silent++;
        if (tile.blocks[k].passes > 0 && tile.blocks[k].zero_planes == 0) full++;
      end
      hd_tb_report::info($sformatf("%0d blocks without a one bit, %0d coding every plane", silent,
                                   full));
      if (silent == 0 || full == 0) hd_tb_report::error("ROI plane stimulus misses its corner");
    end
  endtask

  // Bypass under an ROI shift of the largest Mb, so the raw passes start
  // inside the shifted planes. The rectangle reaches into every block, so
  // no block is background only, where ffmpeg counts zero bit-planes from
  // Mb. ffmpeg and JJ2000 must both read the image back exactly. Round 0
  // has bypass alone, round 1 bypass with terminate-all.
  task test_roi_bypass();
    env.init();
    for (int round = 0; round < 2; round++) begin
      hd_tb_job   job = lossless_job($sformatf("roi_bypass_%0d", round), 1, 8, 0, 2, 4, 4);
      hd_tb_image image;
      hd_model_pkg::hd_model_tile tile;
      int         read_before = env.scoreboard.roi_bypass_read;
      int         raw_blocks = 0;
      string      why;

      job.comp[0].style = (round == 0) ? 6'h01 : 6'h05;
      one_tile(job, 0, 0, 32, 32);
      job.comp[0].roi_shift = hd_tb_random_job::largest_mb(job, 0);
      job.roi_enable = 4'b0001;
      job.roi_rect[0] = '{4, 4, 20, 16};
      image = env.gen.make_image(job, IMG_NOISE);
      hd_tb_report::info($sformatf("style 0x%02h, ROI shift %0d", job.comp[0].style,
                                   job.comp[0].roi_shift));
      if (job.comp[0].roi_shift < 5) hd_tb_report::error("ROI shift below five bit-planes");

      env.run_image(job, image);
      if (env.scoreboard.roi_bypass_read != read_before + 1)
        hd_tb_report::error({job.name, ": ffmpeg did not read the image back exactly"});
      if (env.scoreboard.jj2000_exact(
              job.name, image, {env.scoreboard.work_dir, "/", job.name, ".j2k"}, why
          ) != 0)
        hd_tb_report::error({job.name, ": ", why});
      else hd_tb_report::info({job.name, ": JJ2000's decode matches the source"});
      tile = env.model.model.tile;
      foreach (tile.blocks[k]) if (tile.blocks[k].passes > 10) raw_blocks++;
      hd_tb_report::info($sformatf("%0d blocks reach a raw pass", raw_blocks));
      if (raw_blocks == 0) hd_tb_report::error("no block reaches a raw pass");
    end
  endtask

  // A first-layer budget below the SOT and SOD bytes, later layers tight and
  // the last one open, so the codestream still decodes exactly
  task test_corner_tiny_budget();
    env.init();
    for (int round = 0; round < 3; round++) begin
      hd_tb_job   job = lossless_job($sformatf("tiny_budget_%0d", round), 3, 8, 0, 2, 4, 4);
      hd_tb_job   jobs[$];
      hd_tb_entry entries[$];
      hd_tb_image image;
      job.mct = 1;
      job.layers = 3;
      job.prog = round % 5;
      job.sop = (round == 1);
      job.eph = (round >= 1);
      job.tp_split = (round == 2);
      one_tile(job, 5, 3, 40, 24);
      image = env.gen.make_image(job, IMG_SMOOTH, 12.0);
      env.gen.place_image(job, image, env.mem);
      env.gen.expand(job, jobs);
      env.measure_full(jobs);
      jobs[0].budget[0] = env.rng.range(1, 13);
      jobs[0].budget[1] = int'(jobs[0].full_bytes[1] / 2);
      jobs[0].budget[2] = 0;
      hd_tb_report::info($sformatf("budgets %0d, %0d, open; lossless %0d", jobs[0].budget[0],
                                   jobs[0].budget[1], jobs[0].full_bytes[2]));
      env.run_jobs(jobs, entries);
      if (!entries[0].expected.flags[0])
        hd_tb_report::error("the model does not report BUDGET_IMPOSSIBLE for the tiny budget");
      env.scoreboard.decode_image(job.name, image, entries);
    end
  endtask

  // Precincts one and two samples wide, so every code block of a band is one
  // or two coefficients across, with no style flag, each flag alone and all
  // six. Component 0 has the one-sample precincts and component 1 the
  // two-sample ones.
  task test_narrow_precincts();
    hd_tb_job   base_jobs[$];
    hd_tb_image images[$];
    int         styles[8] = '{6'h00, 6'h01, 6'h02, 6'h04, 6'h08, 6'h10, 6'h20, 6'h3f};
    env.init();
    foreach (styles[i]) begin
      hd_tb_job job = lossless_job($sformatf("narrow_%02h", styles[i]), 2, 12, 0, 2, 4, 4);
      for (int c = 0; c < 2; c++) begin
        job.comp[c].style = styles[i];
        for (int r = 0; r < 6; r++) begin
          job.comp[c].ppx[r] = (r == 0) ? c : c + 1;
          job.comp[c].ppy[r] = (r == 0) ? 3 : 4;
        end
      end
      one_tile(job, 2 * i + 1, i, 18, 13);
      base_jobs.push_back(job);
      images.push_back(env.gen.make_image(job, (i % 2) ? IMG_NOISE : IMG_SMOOTH, 40.0));
    end
    env.run_images(base_jobs, images);
  endtask

  // ---------------------------------------------------------------------------
  // 9/7 accuracy
  // ---------------------------------------------------------------------------

  // 9/7 tiles from 8 to 16 bits at steps from a quarter of an LSB (at the
  // band's gain) to eight LSBs, with and without ICT, judged against the
  // double model. With model_only the model's own codestreams are decoded,
  // so the rule is checked on the specification's arithmetic alone.
  task test_lossy_accuracy(bit model_only);
    int         precision[6] = '{16, 15, 14, 12, 8, 16};
    int         comps    [6] = '{3, 1, 3, 1, 2, 1};
    int         levels   [6] = '{4, 5, 5, 3, 2, 5};
    int         finer    [6] = '{2, 0, -4, -3, -1, 1};
    int         width    [6] = '{48, 40, 64, 32, 7, 64};
    int         height   [6] = '{40, 24, 64, 32, 5, 48};
    hd_tb_image_kind_e kind[6] = '{IMG_SMOOTH, IMG_NOISE, IMG_SMOOTH, IMG_BRIGHT, IMG_NOISE, IMG_EDGES};
    hd_tb_job   base_jobs[$];
    hd_tb_image images[$];
    env.init();
    foreach (precision[i]) begin
      hd_tb_job job = lossless_job($sformatf("lossy_%0d", i), comps[i], precision[i], i % 2,
                                   levels[i], 5, 4);
      job.mct = comps[i] >= 3;
      for (int c = 0; c < comps[i]; c++) begin
        job.comp[c].irreversible = 1;
        job.comp[c].guard = 3;
        for (int b = 0; b < 16; b++) begin
          job.comp[c].step_exp[b]  = precision[i] + hd_tb_random_job::band_gain(b) + finer[i];
          job.comp[c].step_mant[b] = env.rng.range(0, 2047);
        end
      end
      one_tile(job, 2 * i + 1, 3 * i, width[i], height[i]);
      base_jobs.push_back(job);
      images.push_back(env.gen.make_image(job, kind[i], precision[i] > 12 ? 400.0 : 12.0));
    end
    if (!model_only) begin
      env.run_images(base_jobs, images);
      return;
    end
    foreach (base_jobs[i]) model_decode(base_jobs[i], images[i]);
  endtask

  // Random 9/7 tiles of every image kind, 8 to 16 bits, one component or
  // three under the ICT, steps from two LSBs to a quarter of an LSB at the
  // band gain. Tile i draws from its own generator, so the first tiles of a
  // long run are the tiles of a short one (+tiles sets the count).
  // scripts/dwt_width.py --random draws the same tiles.
  task test_lossy_random();
    hd_tb_image_kind_e kinds[5] = '{IMG_SMOOTH, IMG_EDGES, IMG_ZERO, IMG_NOISE, IMG_BRIGHT};
    hd_tb_job          base_jobs[$];
    hd_tb_image        images[$];
    int                count = 8;
    void'($value$plusargs("tiles=%d", count));
    env.init();
    for (int i = 0; i < count; i++) begin
      hd_tb_rand  tile_rng = new(64'd977 * seed + i);
      hd_tb_job   job;
      hd_tb_image image;
      int         precision = tile_rng.range(8, 16);
      int         ncomp = tile_rng.chance(50) ? 3 : 1;
      int         levels = tile_rng.range(1, 5);
      int         finer = tile_rng.range(-1, 2);
      int         width = tile_rng.range(16, 64);
      int         height = tile_rng.range(16, 64);
      bit         is_signed = tile_rng.chance(25);
      job = lossless_job($sformatf("random97_%0d", i), ncomp, precision, is_signed, levels, 5, 4);
      job.mct = ncomp == 3;
      for (int c = 0; c < ncomp; c++) begin
        job.comp[c].irreversible = 1;
        job.comp[c].guard = 2;
        for (int b = 0; b < 16; b++) begin
          job.comp[c].step_exp[b]  = precision + hd_tb_random_job::band_gain(b) + finer;
          job.comp[c].step_mant[b] = tile_rng.range(0, 2047);
        end
      end
      one_tile(job, tile_rng.range(0, 3), tile_rng.range(0, 3), width, height);
      image = new(job.xosiz, job.yosiz, width, height, ncomp);
      for (int c = 0; c < ncomp; c++) begin
        image.precision[c] = precision;
        image.is_signed[c] = is_signed;
      end
      image.noise = precision > 12 ? 400.0 : 12.0;
      image.generate_kind(kinds[i%5], tile_rng);
      hd_tb_report::info($sformatf(
                         "random97_%0d: %0d x %0d, %0d component(s) of %0d bits%s, %0d levels, steps 2^%0d LSB at the band gain, %s",
                         i,
                         width,
                         height,
                         ncomp,
                         precision,
                         is_signed ? " signed" : "",
                         levels,
                         -finer,
                         kinds[i%5].name()
                         ));
      base_jobs.push_back(job);
      images.push_back(image);
    end
    env.run_images(base_jobs, images);
  endtask

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------

  // Small jobs for the cover point bins that the constrained-random CI lines
  // do not draw: ROI shift zero, shift at the largest Mb and Mb + s of 50,
  // 1-bit signed samples, one and two components with MCT, a budgeted single
  // layer, and every progression with and without tile-part split. MCT on
  // fewer than three components and PCRL with tile-part split are refused.
  // The sixteen-layer jobs are in cover_directed, so that a fault of sixteen
  // layers cannot stop these bins from being counted.
  task test_cover_jobs();
    hd_tb_job   base_jobs[$];
    hd_tb_image images[$];
    hd_tb_job   job;
    env.init();

    // ROI shift zero on component 0 and at the largest Mb on component 1
    job = lossless_job("cover_roi", 2, 8, 0, 1, 2, 2);
    one_tile(job, 0, 0, 16, 16);
    job.roi_enable = 4'b0001;
    job.roi_rect[0] = '{0, 0, 8, 8};
    job.comp[1].roi_shift = hd_tb_random_job::largest_mb(job, 1);
    base_jobs.push_back(job);
    images.push_back(env.gen.make_image(job, IMG_NOISE));

    // Two guard bits give HH an Mb of 19 on 16-bit samples, so the largest
    // shift of 31 reaches Mb + s = 50
    job = lossless_job("cover_roi_planes_50", 1, 16, 0, 1, 3, 3);
    one_tile(job, 0, 0, 16, 16);
    job.roi_enable = 4'b0001;
    job.roi_rect[0] = '{0, 0, 16, 8};
    job.comp[0].roi_shift = 31;
    base_jobs.push_back(job);
    images.push_back(env.gen.make_image(job, IMG_NOISE));
    hd_tb_report::info($sformatf("cover_roi_planes_50: largest Mb %0d, shift 31",
                                 hd_tb_random_job::largest_mb(job, 0)));

    job = lossless_job("cover_one_bit_signed", 1, 1, 1, 1, 2, 2);
    one_tile(job, 1, 0, 12, 10);
    base_jobs.push_back(job);
    images.push_back(env.gen.make_image(job, IMG_NOISE));

    job = lossless_job("cover_mct_one_comp", 1, 8, 0, 1, 3, 3);
    job.mct = 1;
    one_tile(job, 0, 0, 8, 8);
    base_jobs.push_back(job);
    images.push_back(env.gen.make_image(job, IMG_NOISE));

    job = lossless_job("cover_mct_two_comps", 2, 8, 0, 1, 3, 3);
    job.mct = 1;
    one_tile(job, 0, 0, 8, 8);
    base_jobs.push_back(job);
    images.push_back(env.gen.make_image(job, IMG_NOISE));

    for (int prog = 0; prog < 5; prog++)
    for (int split = 0; split < 2; split++) begin
      job = lossless_job($sformatf("cover_prog%0d_split%0d", prog, split), 2, 8, 0, 2, 2, 2);
      job.prog = prog;
      job.tp_split = split;
      job.layers = 2;
      one_tile(job, 0, 0, 16, 16);
      base_jobs.push_back(job);
      images.push_back(env.gen.make_image(job, IMG_SMOOTH, 20.0));
    end
    env.run_images(base_jobs, images);
    cover_budgeted("cover_budget_1", 1);
  endtask

  // The sixteen-layer jobs of the cover points: sixteen budgeted layers with
  // the last left open, then sixteen layers without budgets
  task test_cover_directed();
    hd_tb_job   base_jobs[$];
    hd_tb_image images[$];
    hd_tb_job   job;
    env.init();
    cover_budgeted("cover_budget_16", 16);
    job = lossless_job("cover_layers_16", 1, 8, 0, 2, 3, 3);
    job.layers = 16;
    one_tile(job, 0, 0, 20, 20);
    base_jobs.push_back(job);
    images.push_back(env.gen.make_image(job, IMG_SMOOTH, 20.0));
    env.run_images(base_jobs, images);
  endtask

  // One budgeted 24 x 24 tile: a single layer at 3/5 of the lossless size, or
  // sixteen layers with the last left open
  task cover_budgeted(string name, int layers);
    hd_tb_job   jobs[$];
    hd_tb_entry entries[$];
    hd_tb_image image;
    hd_tb_job   job;
    longint     full;
    job = lossless_job(name, 1, 8, 0, 2, 3, 3);
    job.layers = layers;
    one_tile(job, 0, 0, 24, 24);
    image = env.gen.make_image(job, IMG_SMOOTH, 20.0);
    env.gen.place_image(job, image, env.mem);
    env.gen.expand(job, jobs);
    env.measure_full(jobs);
    full = jobs[0].full_bytes[job.layers-1];
    if (layers == 1) jobs[0].budget[0] = int'(full * 3 / 5);
    else for (int l = 0; l < layers - 1; l++) jobs[0].budget[l] = int'(20 + full * (l + 1) / 16);
    hd_tb_report::info($sformatf("%s: budgets %p, lossless %0d", job.name, jobs[0].budget, full));
    env.run_jobs(jobs, entries);
    env.scoreboard.decode_image(job.name, image, entries);
  endtask

  // ---------------------------------------------------------------------------
  // Output hold
  // ---------------------------------------------------------------------------

  // Codestream write responses held 3,000 clocks each on a 2 x 2 tiled image.
  // The tile in the packet stage keeps its slot until its last response, so
  // the fourth tile may take no slot and read no pixel before then, and it
  // must take the first tile's slot.
  task test_output_hold();
    hd_tb_job   job = lossless_job("output_hold", 3, 10, 0, 3, 4, 4);
    hd_tb_job   jobs[$];
    hd_tb_entry entries[$];
    hd_tb_image image;
    int         hold = 3000;
    longint     last_response = -1;
    longint     last_coef_write[4] = '{-1, -1, -1, -1};
    longint     first_coef_write[4] = '{-1, -1, -1, -1};
    longint     pixel_reads[$];
    longint     first_late_pixel = -1;
    int         tile_slot[4] = '{-1, -1, -1, -1};
    int         front = -1;
    bit         done;

    env.init();
    void'($value$plusargs("output_hold=%d", hold));
    env.dram_cfg.slow_write_id = 16;
    env.dram_cfg.slow_write_latency = hold;
    job.mct = 1;
    env.gen.tiled(job, 40, 40, 2, 2);
    image = env.gen.make_image(job, IMG_NOISE);
    env.gen.place_image(job, image, env.mem);
    env.gen.expand(job, jobs);
    if (jobs.size() != 4) begin
      hd_tb_report::error($sformatf("output_hold needs four tiles, the image has %0d", jobs.size()));
      return;
    end

    // A coefficient write to a new slot starts the next tile in the front
    // stage. Pixel reads after the third tile's last coefficient write are
    // the fourth tile's.
    fork
      begin
        int writes[$];
        while (!done) begin
          @(env.b_vif.mon);
          if (env.b_vif.mon.awvalid && env.b_vif.mon.awready && env.b_vif.mon.awid == 16)
            writes.push_back(output_tile(jobs, env.b_vif.mon.awaddr));
          if (env.b_vif.mon.bvalid && env.b_vif.mon.bready && env.b_vif.mon.bid == 16 &&
              writes.size() > 0 && writes.pop_front() == 0)
            last_response = env.cycle;
        end
      end
      while (!done) begin
        @(env.a_vif.mon);
        if (env.a_vif.mon.awvalid && env.a_vif.mon.awready) begin
          int slot = slot_of(env.a_vif.mon.awaddr);
          if (slot >= 0 && (front < 0 || slot != tile_slot[front]) && front < 3) begin
            front++;
            tile_slot[front] = slot;
            first_coef_write[front] = env.cycle;
          end
          if (slot >= 0) last_coef_write[front] = env.cycle;
        end
        if (env.a_vif.mon.arvalid && env.a_vif.mon.arready && slot_of(env.a_vif.mon.araddr) < 0 &&
            front == 2)
          pixel_reads.push_back(env.cycle);
      end
    join_none

    hd_tb_report::info({"image ", job.describe(), $sformatf(" kind %s, 4 tiles", image.kind.name())});
    env.run_jobs(jobs, entries);
    done = 1;
    env.scoreboard.decode_image(job.name, image, entries);

    hd_tb_report::info($sformatf(
                       "slots %p, first coefficient writes %p, last %p, last codestream response of tile 0 at %0d",
                       tile_slot,
                       first_coef_write,
                       last_coef_write,
                       last_response
                       ));
    foreach (pixel_reads[i])
    if (pixel_reads[i] > last_coef_write[2] && first_late_pixel < 0) first_late_pixel = pixel_reads[i];
    if (front != 3 || last_response < 0) begin
      hd_tb_report::error("output_hold: the four tiles and the held responses were not all seen");
      return;
    end
    if (first_coef_write[1] > last_response || first_coef_write[2] > last_response)
      hd_tb_report::error("output_hold: the hold ended before the second and third tiles took their slots");
    if (first_coef_write[3] <= last_response)
      hd_tb_report::error($sformatf(
                          "output_hold: the fourth tile wrote coefficients at clock %0d, before the last codestream response of tile 0 at %0d",
                          first_coef_write[3],
                          last_response
                          ));
    if (first_late_pixel >= 0 && first_late_pixel <= last_response)
      hd_tb_report::error($sformatf(
                          "output_hold: a pixel read at clock %0d, after the third tile's coefficients and before the last codestream response of tile 0 at %0d",
                          first_late_pixel,
                          last_response
                          ));
    if (tile_slot[3] != tile_slot[0])
      hd_tb_report::error($sformatf("output_hold: the fourth tile took slot %0d, not the first tile's slot %0d",
                                    tile_slot[3], tile_slot[0]));
  endtask

  // Port B held for 5,000 clocks while a 256 x 256 three-component tile is
  // coded: its codestream write responses (ID 16), or AWREADY and WREADY
  // with hold_ready. The hold starts at the first codestream write of a small
  // first tile and ends 5,000 clocks after the large tile's first block
  // fetch or the start, whichever is later, and the lanes' traffic is counted
  // in those 5,000 clocks.
  task test_corner_output_hold(bit hold_ready);
    string      name = hold_ready ? "hold_ready" : "hold_response";
    hd_tb_job   small_job = lossless_job({name, "_small"}, 3, 12, 0, 3, 5, 5);
    hd_tb_job   large_job = lossless_job({name, "_large"}, 3, 8, 0, 2, 5, 5);
    hd_tb_job   base_jobs[$];
    hd_tb_image images[$];
    int         length = 5000;
    int         small_slot = -1;
    longint     coding_start = -1;
    longint     window_start = -1;
    longint     window_end = -1;
    int         lane_writes[16];
    int         late_writes = 0;
    int         fetches = 0;
    int         late_fetches = 0;
    longint     last_fetch = -1;
    int         port_b_writes = 0;
    int         held_responses = 0;
    int         after_writes = 0;
    int         lanes_writing = 0;
    string      counts = "";
    bit         done;

    env.init();
    small_job.mct = 1;
    large_job.mct = 1;
    one_tile(small_job, 0, 0, 64, 64);
    one_tile(large_job, 0, 0, 256, 256);
    base_jobs.push_back(small_job);
    base_jobs.push_back(large_job);
    images.push_back(env.gen.make_image(small_job, IMG_NOISE));
    images.push_back(env.gen.make_image(large_job, IMG_SMOOTH, 8.0));
    env.dram_cfg.hold_port = "b";
    env.dram_cfg.hold_write_id = hold_ready ? -1 : 16;
    env.dram_cfg.hold_ready = hold_ready;
    foreach (lane_writes[i]) lane_writes[i] = 0;

    fork
      // start and end of the hold
      while (!done) begin
        @(env.b_vif.mon);
        if (env.dram_cfg.hold_from < 0 && env.b_vif.mon.awvalid && env.b_vif.mon.awready &&
            env.b_vif.mon.awid == 16) begin
          env.dram_cfg.hold_from = env.b_slave.cycle + 1;
          hd_tb_report::info($sformatf("port B hold from clock %0d", env.cycle));
        end
        if (window_start < 0 && env.dram_cfg.hold_from >= 0 && coding_start >= 0) begin
          window_start = env.cycle;
          window_end = env.cycle + length;
          env.dram_cfg.hold_until = env.b_slave.cycle + length;
          hd_tb_report::info($sformatf("large tile coding from clock %0d, hold until clock %0d",
                                       coding_start, window_end));
        end
      end

      // block fetches on port A
      while (!done) begin
        @(env.a_vif.mon);
        if (env.a_vif.mon.arvalid && env.a_vif.mon.arready && env.a_vif.mon.arid == 1) begin
          int slot = slot_of(env.a_vif.mon.araddr);
          if (small_slot < 0) small_slot = slot;
          else if (slot != small_slot && coding_start < 0) coding_start = env.cycle;
          if (window_start >= 0 && env.cycle > window_start && env.cycle < window_end) begin
            fetches++;
            last_fetch = env.cycle;
            if (env.cycle >= window_end - 1000) late_fetches++;
          end
        end
      end

      // lane writes and codestream responses on port B
      while (!done) begin
        @(env.b_vif.mon);
        if (window_start >= 0 && env.cycle > window_start + 2 && env.cycle < window_end) begin
          if (env.b_vif.mon.awvalid && env.b_vif.mon.awready) begin
            port_b_writes++;
            if (env.b_vif.mon.awid < 16) begin
              lane_writes[env.b_vif.mon.awid]++;
              if (env.cycle >= window_end - 1000) late_writes++;
            end
          end
          if (env.b_vif.mon.wvalid && env.b_vif.mon.wready && hold_ready) port_b_writes++;
          if (env.b_vif.mon.bvalid && env.b_vif.mon.bready && env.b_vif.mon.bid == 16)
            held_responses++;
        end
        if (window_end >= 0 && env.cycle >= window_end && env.cycle < window_end + length &&
            env.b_vif.mon.awvalid && env.b_vif.mon.awready && env.b_vif.mon.awid < 16)
          after_writes++;
      end
    join_none

    env.run_images(base_jobs, images);
    done = 1;

    foreach (lane_writes[i]) begin
      counts = {counts, $sformatf(" %0d", lane_writes[i])};
      if (lane_writes[i] > 0) lanes_writing++;
    end
    hd_tb_report::info($sformatf(
                       "%s: in the %0d held clocks, lane write bursts by ID%s (%0d lanes, %0d in the last 1,000 clocks), block fetches %0d (%0d in the last 1,000 clocks, last at clock %0d); lane write bursts in the %0d clocks after %0d",
                       name,
                       length,
                       counts,
                       lanes_writing,
                       late_writes,
                       fetches,
                       late_fetches,
                       last_fetch,
                       length,
                       after_writes
                       ));
    if (window_start < 0) begin
      hd_tb_report::error({name, ": the hold never met the large tile in the coding stage"});
      return;
    end
    if (fetches == 0 || late_fetches == 0)
      hd_tb_report::error({name, ": the lanes stopped taking blocks during the hold"});
    if (hold_ready) begin
      if (port_b_writes != 0)
        hd_tb_report::error($sformatf("%s: %0d port B write handshakes while AWREADY and WREADY were held",
                                      name, port_b_writes));
      if (after_writes == 0)
        hd_tb_report::error({name, ": no lane wrote after the hold"});
    end else begin
      if (held_responses != 0)
        hd_tb_report::error($sformatf("%s: %0d codestream responses inside the hold", name,
                                      held_responses));
      if (late_writes == 0 || lanes_writing == 0)
        hd_tb_report::error({name, ": the lanes stopped writing during the hold"});
    end
  endtask

  // ---------------------------------------------------------------------------
  // Model against ffmpeg, without the encoder
  // ---------------------------------------------------------------------------

  task model_decode(hd_tb_job base_job, hd_tb_image image);
    hd_tb_job   jobs   [$];
    hd_tb_entry entries[$];
    env.gen.place_image(base_job, image, env.mem);
    env.gen.expand(base_job, jobs);
    hd_tb_report::info({"image ", base_job.describe(), " kind ", image.kind.name()});
    foreach (jobs[i]) begin
      hd_tb_entry entry = env.expect_job(jobs[i]);
      if (entry.expected.result != 0) begin
        hd_tb_report::info($sformatf(
                           "model result 0x%02h flags 0x%02h, nothing to decode",
                           entry.expected.result,
                           entry.expected.flags
                           ));
        env.scoreboard.pending.delete();
        return;
      end
      entry.status = new();
      entry.done = 1;
      entry.output_bytes = entry.expected.bytes;
      entries.push_back(entry);
    end
    env.scoreboard.pending.delete();
    env.scoreboard.decode_image(base_job.name, image, entries);
  endtask

  task test_model_ffmpeg();
    env.init();
    for (int i = 0; i < 6; i++) begin
      hd_tb_job job = env.gen.random_template($sformatf("model_%0d", i));
      if (i % 2) env.gen.tiled(job, env.rng.range(8, 40), env.rng.range(8, 40), 2, 2);
      model_decode(job, env.gen.make_image(job, hd_tb_image_kind_e'(env.rng.range(0, 4)), 20.0));
    end
  endtask

  // The model's codestreams of the three ffmpeg fault classes, decoded by
  // both decoders without the encoder
  task test_model_decoders();
    env.init();
    for (int i = 0; i < 12; i++) begin
      hd_tb_job job = env.gen.random_template($sformatf("decoders_%0d", i));
      job.ncomp = 1;
      job.mct = 0;
      case (i % 3)
        0: begin
          int mb;
          job.comp[0].levels = env.rng.range(1, env.limits.levels_max);
          mb = hd_tb_random_job::largest_mb(job, 0);
          job.comp[0].roi_shift = mb;
          job.roi_enable = 4'b0001;
          job.roi_rect[0] = '{0, 0, env.rng.range(1, 20), env.rng.range(1, 20)};
          job.comp[0].style = env.rng.range(0, 63);
          job.comp[0].style[0] = (i % 2 == 0);
        end
        1: begin
          job.prog = 4;
          for (int r = 0; r < 6; r++) begin
            job.comp[0].ppx[r] = env.rng.range(r == 0 ? 0 : 1, 4);
            job.comp[0].ppy[r] = env.rng.range(r == 0 ? 0 : 1, 4);
          end
        end
        default: begin
          job.prog = 2;
          job.ncomp = 2;
          job.comp[1].precision = job.comp[0].precision;
          job.comp[1].is_signed = job.comp[0].is_signed;
          job.comp[0].levels = env.limits.levels_max;
          job.comp[1].levels = 1;
          job.comp[1].xcb = 3;
          job.comp[1].ycb = 3;
          env.gen.single_tile(job, env.rng.range(3, 12), 2);
        end
      endcase
      model_decode(job, env.gen.make_image(job, hd_tb_image_kind_e'(env.rng.range(0, 4)), 20.0));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Performance
  // ---------------------------------------------------------------------------

  // Stage clocks of each tile seen at the ports
  typedef enum int {
    STAGE_FRONT,
    STAGE_CODING,
    STAGE_RATE,
    STAGE_PACKET
  } perf_stage_e;

  localparam int PERF_TILES_MAX = 16;
  localparam int PERF_STAGES = 4;

  // Image noise of the worst-case target tiles, chosen with +perf_pairs_only
  localparam real NOISE_WORST_53 = 540.0;
  localparam real NOISE_WORST_97 = 960.0;

  // Targets
  localparam real TARGET_PERIOD  = 1.1;
  localparam real TARGET_MQ_BUSY = 0.75;
  localparam real TARGET_RATE    = 0.9;
  localparam real LIGHT_PAIRS    = 10.0;

  longint stage_first[PERF_TILES_MAX][PERF_STAGES];
  longint stage_last [PERF_TILES_MAX][PERF_STAGES];
  int     slot_owner [3];
  int     front_tile;
  int     coef_slot;

  function void stamp(int tile, perf_stage_e stage);
    if (tile < 0 || tile >= PERF_TILES_MAX) return;
    if (stage_first[tile][stage] < 0) stage_first[tile][stage] = env.cycle;
    stage_last[tile][stage] = env.cycle;
  endfunction

  function int slot_of(bit [31:0] addr);
    longint offset = longint'(addr) - longint'(env.work_base);
    if (offset < 0 || offset >= 3 * longint'(env.slot_size)) return -1;
    return int'(offset / env.slot_size);
  endfunction

  function int slot_tile(bit [31:0] addr);
    int slot = slot_of(addr);
    return (slot < 0) ? -1 : slot_owner[slot];
  endfunction

  function int output_tile(hd_tb_job jobs[$], bit [31:0] addr);
    foreach (jobs[t])
    if (addr >= jobs[t].out_addr && longint'(addr) < longint'(jobs[t].out_addr) + jobs[t].out_cap)
      return t;
    return -1;
  endfunction

  // A tile slot changes hands only after the packet stage releases it, and
  // the front stage writes one tile at a time, so a new slot in the
  // coefficient writes starts the next tile.
  task watch_port_a();
    int coef_writes[$];
    forever begin
      @(env.a_vif.mon);
      if (env.a_vif.mon.arvalid && env.a_vif.mon.arready && env.a_vif.mon.arid == 1)
        stamp(slot_tile(env.a_vif.mon.araddr), STAGE_CODING);
      if (env.a_vif.mon.awvalid && env.a_vif.mon.awready) begin
        int slot = slot_of(env.a_vif.mon.awaddr);
        if (slot >= 0 && slot != coef_slot) begin
          front_tile++;
          slot_owner[slot] = front_tile;
          coef_slot = slot;
        end
        if (slot >= 0) stamp(slot_owner[slot], STAGE_FRONT);
        coef_writes.push_back(slot < 0 ? -1 : slot_owner[slot]);
      end
      if (env.a_vif.mon.bvalid && env.a_vif.mon.bready && coef_writes.size() > 0)
        stamp(coef_writes.pop_front(), STAGE_FRONT);
    end
  endtask

  task watch_port_b(hd_tb_job jobs[$]);
    int table_reads[$];
    int writes[17][$];
    forever begin
      @(env.b_vif.mon);
      if (env.b_vif.mon.arvalid && env.b_vif.mon.arready) begin
        int tile = slot_tile(env.b_vif.mon.araddr);
        if (env.b_vif.mon.arid == 0) begin
          stamp(tile, STAGE_RATE);
          table_reads.push_back(tile);
        end else stamp(tile, STAGE_PACKET);
      end
      if (env.b_vif.mon.rvalid && env.b_vif.mon.rready && env.b_vif.mon.rlast &&
          env.b_vif.mon.rid == 0 && table_reads.size() > 0)
        stamp(table_reads.pop_front(), STAGE_RATE);
      if (env.b_vif.mon.awvalid && env.b_vif.mon.awready && env.b_vif.mon.awid <= 16) begin
        int id = env.b_vif.mon.awid;
        int tile = (id == 16) ? output_tile(jobs, env.b_vif.mon.awaddr)
                              : slot_tile(env.b_vif.mon.awaddr);
        stamp(tile, id == 16 ? STAGE_PACKET : STAGE_CODING);
        writes[id].push_back(tile);
      end
      if (env.b_vif.mon.bvalid && env.b_vif.mon.bready && env.b_vif.mon.bid <= 16 &&
          writes[env.b_vif.mon.bid].size() > 0)
        stamp(writes[env.b_vif.mon.bid].pop_front(),
              env.b_vif.mon.bid == 16 ? STAGE_PACKET : STAGE_CODING);
    end
  endtask

  // Progress with the first clock each stage has seen of every tile, and
  // the last of the rate and packet stages, so a run stopped by the watchdog
  // still shows where its tiles were and whether a long rate stage still
  // reads pass tables
  task report_progress(int tile_count);
    forever begin
      string stages = "";
      env.wait_cycles(250_000);
      for (int t = 0; t < tile_count && t < PERF_TILES_MAX; t++)
      if (stage_first[t][STAGE_FRONT] >= 0)
        stages = {
          stages,
          $sformatf(
              " t%0d %0d/%0d/%0d-%0d/%0d-%0d",
              t,
              stage_first[t][STAGE_FRONT],
              stage_first[t][STAGE_CODING],
              stage_first[t][STAGE_RATE],
              stage_last[t][STAGE_RATE],
              stage_first[t][STAGE_PACKET],
              stage_last[t][STAGE_PACKET]
          )
        };
      hd_tb_report::info($sformatf("perf: cycle %0d, %0d of %0d tiles done,%s", env.cycle,
                                   env.scoreboard.finished.size(), tile_count, stages));
    end
  endtask

  // Pairs and passes of the perf tiles from the model alone, for choosing
  // the noise of a case without running the encoder
  task probe_pairs(string name, real noise, hd_tb_job jobs[$]);
    hd_tb_ref probe = new(env.limits);
    longint   pairs = 0;
    longint   samples = 0;
    probe.set_work_area(env.work_base, env.slot_size);
    probe.count_pairs = 1;
    foreach (jobs[t]) begin
      hd_tb_job    open_job = jobs[t].copy(jobs[t].name);
      int          fields   [FIELDS];
      int          words    [DESC_WORDS];
      hd_tb_expect expected;
      int          passes = 0;
      foreach (open_job.budget[l]) open_job.budget[l] = 0;
      open_job.to_fields(fields);
      hd_tb_desc_pack(fields, words);
      expected = probe.predict(open_job, words, env.mem);
      pairs += expected.pairs;
      samples += open_job.samples();
      if (probe.model.tile != null)
        foreach (probe.model.tile.blocks[k]) passes += probe.model.tile.blocks[k].passes;
      $display("PERF_PROBE %s tile=%0d noise=%0.0f pairs_per_sample=%0.3f passes=%0d", name, t,
               noise, real'(expected.pairs) / real'(open_job.samples()), passes);
    end
    $display("PERF_PROBE %s noise=%0.0f pairs_per_sample=%0.3f", name, noise,
             real'(pairs) / real'(samples));
  endtask

  // One line a figure with its target, and a late error when it is missed,
  // so that every figure of the run is printed
  function void check_target(string name, string figure, string target, bit met);
    string line = $sformatf("%s: %s, target %s", name, figure, target);
    if (met) $display("PERF_TARGET %s, met", line);
    else hd_tb_report::late_error({line, ", missed"});
  endfunction

  // 12-bit tiles (three components with MCT and 256 x 256 unless given),
  // five levels, measured after the first tile. The 9/7 case uses ICT,
  // steps of one unit at the band's gain and sixteen budgeted layers spaced
  // by about 0.4 octaves. A run of one tile is measured on that tile, from
  // the start of the run. A worst-case tile must average 11.5 to 12 pairs a
  // sample, a light tile less than ten (its noise comes from +perf_noise on
  // its line), and an ROI tile has one centred rectangle at the smallest
  // shift.
  task run_perf(string name, bit lossy, int block_log2, int tile_side = 256, int tile_count = 4,
                int ncomp = 3, real image_noise = 256.0, bit worst = 0, bit roi = 0,
                bit light = 0);
    hd_tb_job jobs[$];
    hd_tb_entry entries[$];
    hd_tb_job base_job = lossless_job(name, ncomp, 12, 0, 5, block_log2, block_log2);
    int first_measured = (tile_count > 1) ? 1 : 0;
    int measured = tile_count - first_measured;
    hd_tb_image image;
    bit [31:0] cycles, coding, mq_active, lane_busy, tiles;
    real noise = image_noise;
    real pairs_per_sample;
    longint pairs = 0;
    longint rate_sum = 0;
    longint packet_sum = 0;
    longint samples;
    longint port_period;
    longint rate_max = 0;
    real period;
    real mq_busy;
    int passes = 0;
    bit target_tile = tile_side == 256 && ncomp == 3 && !roi && tile_count > 1;
    bit rate_held = lossy && (target_tile || tile_side == 1024 && ncomp == 3);

    env.init();
    if (!env.max_cycles_given) env.max_cycles = 40_000_000;
    // A target tile takes about 200,000 clocks in the front stage alone
    env.stall_cycles = 2_000_000;
    base_job.mct = ncomp >= 3;
    env.gen.offset_max = 0;
    base_job.xosiz = 0;
    base_job.yosiz = 0;
    base_job.xtosiz = 0;
    base_job.ytosiz = 0;
    base_job.xtsiz = tile_side;
    base_job.ytsiz = tile_side;
    base_job.xsiz = tile_side * tile_count;
    base_job.ysiz = tile_side;
    base_job.count_tiles();
    samples = base_job.samples();
    if (lossy) begin
      base_job.layers = 16;
      for (int c = 0; c < ncomp; c++) begin
        base_job.comp[c].irreversible = 1;
        for (int b = 0; b < 16; b++) begin
          base_job.comp[c].step_exp[b]  = 12 + hd_tb_random_job::band_gain(b);
          base_job.comp[c].step_mant[b] = 0;
        end
      end
    end
    if (roi) begin
      base_job.roi_enable = 4'b0001;
      base_job.roi_rect[0] = '{tile_side / 4, tile_side / 4, 3 * tile_side / 4, 3 * tile_side / 4};
      for (int c = 0; c < ncomp; c++)
      base_job.comp[c].roi_shift = hd_tb_random_job::largest_mb(base_job, c);
    end
    void'($value$plusargs("perf_noise=%f", noise));
    env.model.count_pairs = 1;
    image = env.gen.make_image(base_job, IMG_SMOOTH, noise);
    env.gen.place_image(base_job, image, env.mem);
    env.gen.expand(base_job, jobs);
    if ($test$plusargs("perf_pairs_only")) begin
      probe_pairs(name, noise, jobs);
      return;
    end
    if (lossy) begin
      env.measure_full(jobs);
      foreach (jobs[t])
      for (int l = 0; l < 16; l++)
      jobs[t].budget[l] = int'(0.95 * real'(jobs[t].full_bytes[15]) * (2.0 ** (-0.4 * (15 - l))));
      hd_tb_report::info($sformatf("tile 0 budgets %p, lossless %0d", jobs[0].budget,
                                   jobs[0].full_bytes[15]));
    end

    // stage clocks at the ports
    foreach (stage_first[t, s]) begin
      stage_first[t][s] = -1;
      stage_last[t][s]  = -1;
    end
    slot_owner = '{-1, -1, -1};
    front_tile = -1;
    coef_slot  = -1;
    fork
      watch_port_a();
      watch_port_b(jobs);
      report_progress(tile_count);
    join_none

    // counters start when the first tile completes
    fork
      env.run_jobs(jobs, entries);
      begin
        while (env.scoreboard.finished.size() < first_measured) env.wait_cycles(16);
        if (first_measured > 0) env.regs.write(REG_PERF_CTRL, hd_tb_regs::mask(M_PERF_CLEAR));
      end
    join
    foreach (entries[i]) pairs += entries[i].expected.pairs;
    if (env.model.model.tile != null)
      foreach (env.model.model.tile.blocks[k]) passes += env.model.model.tile.blocks[k].passes;
    env.regs.read(REG_PERF_CYCLES, cycles);
    env.regs.read(REG_PERF_CODING, coding);
    env.regs.read(REG_PERF_MQ_ACTIVE, mq_active);
    env.regs.read(REG_PERF_LANE_BUSY, lane_busy);
    env.regs.read(REG_PERF_TILES, tiles);

    // Rate clocks run from the tile's first pass-table read to its first
    // packet-stage read, which overstates them when the packet stage was
    // still busy with the tile before.
    for (int t = 0; t < tile_count && t < PERF_TILES_MAX; t++) begin
      longint rate = stage_first[t][STAGE_PACKET] - stage_first[t][STAGE_RATE];
      longint packet = stage_last[t][STAGE_PACKET] - stage_first[t][STAGE_PACKET];
      longint packet_free = (t == 0) ? 0 : stage_last[t-1][STAGE_PACKET];
      if (t >= first_measured) begin
        rate_sum += rate;
        packet_sum += packet;
        if (rate > rate_max) rate_max = rate;
      end
      $display(
          "PERF_TILE %s tile=%0d front=%0d..%0d coding=%0d..%0d rate=%0d..%0d packet=%0d..%0d rate_clocks=%0d (%0.3f a sample) packet_clocks=%0d (%0.3f a sample) packet_stage_free_at=%0d",
          name, t, stage_first[t][STAGE_FRONT], stage_last[t][STAGE_FRONT],
          stage_first[t][STAGE_CODING], stage_last[t][STAGE_CODING], stage_first[t][STAGE_RATE],
          stage_last[t][STAGE_RATE], stage_first[t][STAGE_PACKET], stage_last[t][STAGE_PACKET],
          rate, real'(rate) / real'(samples), packet, real'(packet) / real'(samples), packet_free);
    end

    pairs_per_sample = real'(pairs) / (real'(samples) * tile_count);
    period = real'(cycles) / (real'(samples) * measured);
    mq_busy = real'(mq_active) / (real'(coding) * env.limits.coders + 1e-9);
    port_period = (tile_count > 1) ?
        (stage_last[tile_count-1][STAGE_PACKET] - stage_last[0][STAGE_PACKET]) / (tile_count - 1) : 0;
    $display(
        "PERF %s cycles_per_sample=%0.3f tile_period=%0d mq_busy=%0.3f pairs_per_sample=%0.2f tiles=%0d coding_cycles=%0d lane_busy=%0d rate_clocks=%0d packet_clocks=%0d samples=%0d port_period=%0d noise=%0.0f last_tile_passes=%0d",
        name, period, cycles / measured, mq_busy, pairs_per_sample, tiles, coding, lane_busy,
        rate_sum / measured, packet_sum / measured, samples, port_period, noise, passes);
    $fflush();

    // Targets of the line. The rate stage is held to 0.9 of the tile period
    // at one sample a clock, on its longest measured tile.
    if (target_tile) begin
      check_target(name, $sformatf("tile period %0.3f cycles a sample", period),
                   $sformatf("at most %0.3f", TARGET_PERIOD), period <= TARGET_PERIOD);
      check_target(name, $sformatf("MQ busy %0.1f%%", 100.0 * mq_busy),
                   $sformatf("at least %0.1f%%", 100.0 * TARGET_MQ_BUSY),
                   mq_busy >= TARGET_MQ_BUSY);
    end
    if (rate_held)
      check_target(name, $sformatf("rate stage %0d clocks, %0.3f of the tile period", rate_max,
                                   real'(rate_max) / real'(samples)),
                   $sformatf("at most %0.3f", TARGET_RATE),
                   real'(rate_max) <= TARGET_RATE * real'(samples));
    if (!target_tile && !rate_held)
      $display("PERF_TARGET %s: reported only", name);

    // The target figures hold only on tiles of at most twelve pairs a sample
    if (tile_side == 256 && !roi && pairs_per_sample > 12.0)
      hd_tb_report::late_error($sformatf(
                               "%s: %0.2f pairs a sample, above the twelve of the target tiles",
                               name,
                               pairs_per_sample
                               ));
    if (worst && pairs_per_sample < 11.5)
      hd_tb_report::late_error($sformatf(
                               "%s: %0.2f pairs a sample, below the 11.5 of a worst-case tile",
                               name,
                               pairs_per_sample
                               ));
    if (light && pairs_per_sample >= LIGHT_PAIRS)
      hd_tb_report::late_error($sformatf(
                               "%s: %0.2f pairs a sample, not below the %0.0f of a light tile",
                               name,
                               pairs_per_sample,
                               LIGHT_PAIRS
                               ));
    if (roi && passes <= 8192)
      hd_tb_report::late_error($sformatf("%s: %0d passes, within the pass cache", name, passes));
    env.scoreboard.decode_image(name, image, entries);
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------

  // Tests of other files override this
  virtual task run_extra(string name);
    hd_tb_report::error({"unknown test ", name});
  endtask

  task run(string name);
    case (name)
      "regs":              test_regs();
      "reset_first_cycle": test_reset_first_cycle();
      "reset_mid":         test_reset_mid();
      "refuse":            test_refuse();
      "queue_full":        test_queue_full();
      "status_full":       test_status_full();
      "abort":             test_abort();
      "r1_2x2":            test_r1_2x2();
      "r1_sweep":          test_r1_sweep();
      "r2_back_to_back":   test_r2_back_to_back();
      "r3_in_order":       test_r3_in_order();
      "r4_odd_offsets":    test_r4_odd_offsets();
      "error_response":    test_error_response();
      "random":            test_random();
      "multi_tile":        test_multi_tile();
      "images":            test_images();
      "output_stall":      test_output_stall();
      "perf_lossless":     run_perf("perf_lossless", 0, 6);
      "perf_lossy":        run_perf("perf_lossy", 1, 6);
      "perf_cb32":         run_perf("perf_cb32", 1, 5);
      "perf_cb32_lossless": run_perf("perf_cb32_lossless", 0, 5);
      "perf_small":        run_perf("perf_small", 0, 6, 64, 16);
      "perf_small_lossy":  run_perf("perf_small_lossy", 1, 6, 64, 16);
      "perf_big16":        run_perf("perf_big16", 1, 4, 1024, 1, 1);
      "perf_big64":        run_perf("perf_big64", 1, 6, 1024, 1, 3);
      "perf_roi":          run_perf("perf_roi", 1, 5, 256, 1, 3, 256.0, 0, 1);
      "perf_worst_lossless": run_perf("perf_worst_lossless", 0, 6, 256, 4, 3, NOISE_WORST_53, 1);
      "perf_worst_lossy":  run_perf("perf_worst_lossy", 1, 6, 256, 4, 3, NOISE_WORST_97, 1);
      "perf_worst_cb32_lossless":
      run_perf("perf_worst_cb32_lossless", 0, 5, 256, 4, 3, NOISE_WORST_53, 1);
      "perf_worst_cb32":   run_perf("perf_worst_cb32", 1, 5, 256, 4, 3, NOISE_WORST_97, 1);
      "perf_light_lossless": run_perf("perf_light_lossless", 0, 6, 256, 3, 3, 256.0, 0, 0, 1);
      "perf_light_lossy":  run_perf("perf_light_lossy", 1, 6, 256, 3, 3, 256.0, 0, 0, 1);
      "model_ffmpeg":      test_model_ffmpeg();
      "model_decoders":    test_model_decoders();
      "constrained":       test_constrained();
      "corner_subbands":   test_corner_subbands();
      "corner_carry":      test_corner_carry();
      "corner_roi_planes": test_corner_roi_planes();
      "roi_bypass":        test_roi_bypass();
      "corner_tiny_budget": test_corner_tiny_budget();
      "output_hold":       test_output_hold();
      "corner_output_hold": test_corner_output_hold(0);
      "narrow_precincts":  test_narrow_precincts();
      "lossy_accuracy":    test_lossy_accuracy(0);
      "model_lossy_accuracy": test_lossy_accuracy(1);
      "lossy_random":      test_lossy_random();
      "cover_directed":    test_cover_directed();
      "cover_jobs":        test_cover_jobs();
      "corner_output_ready": test_corner_output_hold(1);
      "validate_fields", "irq_clock", "rate_read_bound", "rate_load_short", "rate_bound_sweep",
      "rate_front_load": hd_tb_tests_ctrl::dispatch(env, seed, name);
      "fill_sweep", "fill_one_layer": begin
        hd_tb_fill_tests fill = new(env, seed);
        fill.run(name);
      end
      "grid_precinct_x", "grid_precinct_y", "grid_last_x", "grid_last_x0", "grid_last_y",
      "grid_last_y0", "grid_column", "grid_hang_rpcl", "grid_hang_pcrl", "grid_hang_cprl",
      "grid_random", "grid_model": hd_tb_tests_grid::run(this, env, seed, name);
      default:             run_extra(name);
    endcase
    env.wait_cycles(20);
    if (env.a_monitor.open_count() + env.b_monitor.open_count() != 0)
      hd_tb_report::error($sformatf(
                          "%0d AXI bursts still open at the end",
                          env.a_monitor.open_count() + env.b_monitor.open_count()
                          ));
    env.finish();
  endtask
endclass
