// =============================================================================
// hd_tb_env.svh
// Testbench components wired to the encoder ports
// =============================================================================

class hd_tb_env;
  virtual hd_tb_apb_if apb_vif;
  virtual hd_tb_axi_if a_vif;
  virtual hd_tb_axi_if b_vif;

  hd_tb_rand           rng;
  hd_tb_limits         limits;
  hd_tb_gen            gen;
  hd_tb_mem            mem;
  hd_tb_dram_cfg       dram_cfg;
  hd_tb_axi_slave      a_slave;
  hd_tb_axi_slave      b_slave;
  hd_tb_axi_monitor    a_monitor;
  hd_tb_axi_monitor    b_monitor;
  hd_tb_apb_driver     apb;
  hd_tb_regs           regs;
  hd_tb_ref            model;
  hd_tb_scoreboard     scoreboard;

  longint              cycle;
  longint              max_cycles        = 300_000;
  bit                  max_cycles_given;
  longint              stall_cycles      = 100_000;
  int                  limit_factor      = 8;
  longint              last_progress;
  int                  submitted;

  // Work area: three slots well clear of sources and outputs
  int unsigned         work_base         = 32'h8000_0000;
  int unsigned         slot_size         = 32'h0800_0000;

  function new(virtual hd_tb_apb_if apb_vif, virtual hd_tb_axi_if a_vif, virtual hd_tb_axi_if b_vif,
               int seed);
    hd_tb_rand a_rng, b_rng, apb_rng;
    this.apb_vif = apb_vif;
    this.a_vif   = a_vif;
    this.b_vif   = b_vif;
    rng          = new(seed);
    limits       = new();
    gen          = new(rng, limits);
    mem          = new();
    dram_cfg     = new();
    a_rng        = new(seed + 1000);
    b_rng        = new(seed + 2000);
    apb_rng      = new(seed + 3000);
    a_slave      = new("a", a_vif, mem, dram_cfg, a_rng);
    b_slave      = new("b", b_vif, mem, dram_cfg, b_rng);
    a_monitor    = new("a", a_vif);
    b_monitor    = new("b", b_vif);
    apb          = new(apb_vif, apb_rng);
    regs         = new(apb);
    model        = new(limits);
    scoreboard   = new(mem);
  endfunction

  // ---------------------------------------------------------------------------
  // Background processes
  // ---------------------------------------------------------------------------

  // DRAM knobs from the command line
  function void plusargs();
    int value;
    if ($test$plusargs("dram_random")) dram_cfg.randomize_knobs(rng);
    if ($value$plusargs("read_latency=%d", value)) dram_cfg.read_latency = value;
    if ($test$plusargs("strict_order")) dram_cfg.strict_order = 1;
    if ($test$plusargs("no_reorder")) dram_cfg.reorder = 0;
    if ($value$plusargs("apb_gap=%d", value)) apb.gap_pct = value;
    if ($test$plusargs("random_style")) gen.random_style = 1;
    if ($test$plusargs("random_precincts")) gen.random_precincts = 1;
    if ($test$plusargs("mixed_depths")) gen.mixed_depths = 1;
    if ($test$plusargs("clean_msbs")) gen.dirty_msbs = 0;
    if ($value$plusargs("comps_max=%d", value)) gen.comps_max = value;
    if ($value$plusargs("stall_cycles=%d", value)) stall_cycles = value;
    if ($value$plusargs("limit_factor=%d", value)) limit_factor = value;
    if ($value$plusargs("output_hold=%d", value)) begin
      dram_cfg.slow_write_id      = 16;
      dram_cfg.slow_write_latency = value;
    end
  endfunction

  task start();
    plusargs();
    apb.idle();
    apb_vif.cb.rst_n <= 1'b0;
    fork
      a_slave.run();
      b_slave.run();
      a_monitor.run();
      b_monitor.run();
      watchdog();
      apb_check();
    join_none
  endtask

  task watchdog();
    forever begin
      @(apb_vif.cb);
      cycle++;
      if (hd_tb_report::verbose && cycle % 20000 == 0)
        hd_tb_report::info($sformatf("cycle %0d, %0d jobs pending", cycle, scoreboard.pending.size()
                           ));
      if (cycle > max_cycles)
        hd_tb_report::error($sformatf("watchdog: test still running after %0d cycles", cycle));
      if (scoreboard.pending.size() > 0 && cycle - last_progress > status_window()) begin
        hd_tb_entry slowest = slowest_pending();
        hd_tb_report::error($sformatf(
                            "watchdog: no status entry for %0d cycles with %0d jobs pending, limit %0d from %s (%s)",
                            cycle - last_progress,
                            scoreboard.pending.size(),
                            status_window(),
                            slowest.job.name,
                            slowest.limit_note
                            ));
      end

      // a frozen memory holds every tile on purpose
      if (scoreboard.pending.size() == 0 || dram_cfg.frozen) last_progress = cycle;
    end
  endtask

  // The next status entry is due within the largest limit of the pending
  // jobs, because each tile finishes within its own limit of the entry
  // before it and refusals only come sooner.
  function hd_tb_entry slowest_pending();
    hd_tb_entry slowest = scoreboard.pending[0];
    foreach (scoreboard.pending[i])
    if (scoreboard.pending[i].cycle_limit > slowest.cycle_limit) slowest = scoreboard.pending[i];
    return slowest;
  endfunction

  function longint status_window();
    longint window = stall_cycles;
    foreach (scoreboard.pending[i])
    if (scoreboard.pending[i].cycle_limit > window) window = scoreboard.pending[i].cycle_limit;
    return window;
  endfunction

  // Clocks one tile may take. Each stage is estimated from the rates of the
  // architecture (1.1 clocks a sample in the front stage, one pair a clock
  // a lane, a block and four passes a clock in each rate sweep, a
  // contribution a clock in the packet stage) with a DRAM round trip per
  // block and per sweep. The sum is scaled by the memory model's slowdown
  // and by limit_factor, and never falls below stall_cycles.
  function longint cycle_limit(hd_tb_job job, hd_tb_expect expected, output string note);
    longint latency  = dram_cfg.read_latency + dram_cfg.read_jitter;
    longint rows     = job.ty1() - job.ty0();
    longint layers   = job.layers;
    longint sweeps;
    longint front;
    longint coding;
    longint rate;
    longint packet;
    longint total;
    real    slowdown = 1.0;
    int     ready;

    // stages
    front  = 11 * job.samples() / 10 + 64 * rows * job.ncomp + 4 * latency;
    coding = (expected.lane_work + expected.blocks * 2 * latency) / limits.coders
           + expected.lane_work_max + 2 * latency;
    sweeps = 21 * expected.budget_layers + layers;
    rate   = sweeps * (expected.blocks + expected.passes / 4 + 8 * expected.packets / layers
           + 2 * latency);
    packet = expected.blocks * layers + expected.bytes.size() / 8 + 16 * expected.packets
           + 4 * latency;

    // memory model
    ready = dram_cfg.ar_ready_pct;
    if (dram_cfg.aw_ready_pct < ready) ready = dram_cfg.aw_ready_pct;
    if (dram_cfg.w_ready_pct < ready) ready = dram_cfg.w_ready_pct;
    if (ready < 100) slowdown *= 100.0 / real'(ready > 0 ? ready : 1);
    if (dram_cfg.r_gap_pct > 0) slowdown *= 100.0 / real'(100 - dram_cfg.r_gap_pct);
    if (dram_cfg.b_gap_pct > 0) slowdown *= 100.0 / real'(100 - dram_cfg.b_gap_pct);
    if (dram_cfg.stall_port != "" && dram_cfg.stall_period > dram_cfg.stall_length)
      slowdown *= real'(dram_cfg.stall_period) / real'(dram_cfg.stall_period - dram_cfg.stall_length);
    if (dram_cfg.slow_write_id >= 0)
      packet += (expected.bytes.size() / 1024 + 2) * dram_cfg.slow_write_latency;

    total = longint'(real'(limit_factor) * slowdown * real'(front + coding + rate + packet));
    note = $sformatf("front %0d, coding %0d, rate %0d, packet %0d, memory x%0.2f, factor %0d",
                     front, coding, rate, packet, slowdown, limit_factor);
    return (total > stall_cycles) ? total : stall_cycles;
  endfunction

  // PREADY and IRQ low in reset, once a reset edge has passed
  task apb_check();
    bit in_reset = 0;
    forever begin
      @(apb_vif.mon);
      if (in_reset && !apb_vif.mon.rst_n) begin
        if (apb_vif.mon.pready) hd_tb_report::error("PREADY high during reset");
        if (apb_vif.mon.irq) hd_tb_report::error("IRQ high during reset");
      end
      in_reset = !apb_vif.mon.rst_n;
    end
  endtask

  task wait_cycles(int count);
    repeat (count) @(apb_vif.cb);
  endtask

  // ---------------------------------------------------------------------------
  // Reset and set-up
  // ---------------------------------------------------------------------------

  // Returns on the first edge that samples rst_n high, so the caller's next
  // drive lands in the first cycle after reset.
  task reset(int cycles = 8);
    apb.idle();
    apb_vif.cb.rst_n <= 1'b0;
    repeat (cycles) @(apb_vif.cb);
    apb_vif.cb.rst_n <= 1'b1;
    @(apb_vif.cb);
    regs.forget();
    model.reset();
    scoreboard.pending.delete();
  endtask

  task read_build();
    bit [31:0] value;
    regs.read(REG_ID, value);
    if (value != hd_tb_regs::mask(M_ID_VALUE))
      hd_tb_report::error($sformatf("ID reads 0x%08h", value));
    regs.read(REG_BUILD, value);
    limits.coders      = hd_tb_regs::field(F_BUILD_CODERS, value);
    limits.cb_max_log2 = hd_tb_regs::field(F_BUILD_CB_MAX_LOG2, value);
    limits.levels_max  = hd_tb_regs::field(F_BUILD_LEVELS_MAX, value);
    if (limits.cb_max_log2 < 2 || limits.cb_max_log2 > 6 || limits.levels_max > 5) begin
      hd_tb_report::error($sformatf("BUILD reads 0x%08h", value));
      limits.cb_max_log2 = 6;
      limits.levels_max  = 5;
    end
    model.reset();
  endtask

  task init();
    reset();
    read_build();
    set_work_area();
    regs.write(REG_IRQ_ENABLE, hd_tb_regs::mask(M_IRQ_DONE));
  endtask

  task set_work_area();
    regs.write(REG_WORK_BASE, work_base);
    regs.write(REG_SLOT_SIZE, slot_size);
    model.set_work_area(work_base, slot_size);
  endtask

  // ---------------------------------------------------------------------------
  // Job flow
  // ---------------------------------------------------------------------------

  function hd_tb_entry expect_job(hd_tb_job job);
    int fields[FIELDS];
    int words[DESC_WORDS];
    hd_tb_expect expected;
    hd_tb_entry  entry;
    job.to_fields(fields);
    hd_tb_desc_pack(fields, words);
    expected = model.predict(job, words, mem);
    entry = scoreboard.add(job, expected, submitted++);
    entry.cycle_limit = cycle_limit(job, expected, entry.limit_note);
    if (!max_cycles_given) max_cycles += entry.cycle_limit;
    return entry;
  endfunction

  // Waits for queue room, then submits; a full queue must answer PSLVERR.
  task submit(hd_tb_job job, output hd_tb_entry entry);
    bit [31:0] state;
    bit        refused;
    forever begin
      regs.read(REG_STATE, state);
      if (hd_tb_regs::field(F_STATE_QUEUE_COUNT, state) < 8) break;
      wait_cycles(32);
    end
    hd_tb_report::debug({"submit ", job.describe()});
    entry = expect_job(job);
    regs.submit(job, refused);
    if (refused) hd_tb_report::error({"SUBMIT refused with room in the queue: ", job.name});
  endtask

  task pop_status(output hd_tb_status status);
    regs.read_status(status);
    if (status.valid) begin
      regs.write(REG_STAT_POP, 1);
      hd_tb_report::info($sformatf("status of tile %0d after %0d clocks, window %0d", status.tile,
                                   cycle - last_progress, status_window()));
      last_progress = cycle;
    end
  endtask

  // Collect status entries until no job is pending
  task collect();
    while (scoreboard.pending.size() > 0) begin
      hd_tb_status status;
      pop_status(status);
      if (status.valid) scoreboard.complete(status);
      else begin
        // The inner fork keeps disable fork from ending the memory models and
        // monitors, which are children of the same calling process.
        fork
          begin
            fork
              wait (apb_vif.irq === 1'b1);
              wait_cycles(256);
            join_any
            disable fork;
          end
        join
        regs.write(REG_IRQ_STATUS, hd_tb_regs::mask(M_IRQ_DONE));
      end
    end
  endtask

  // Submits every job while collecting status in parallel
  task run_jobs(hd_tb_job jobs[$], output hd_tb_entry entries[$]);
    bit submitting = 1;
    entries.delete();
    fork
      begin
        foreach (jobs[i]) begin
          hd_tb_entry entry;
          submit(jobs[i], entry);
          entries.push_back(entry);
        end
        submitting = 0;
      end
      begin
        while (submitting || scoreboard.pending.size() > 0) begin
          if (scoreboard.pending.size() == 0) wait_cycles(16);
          else collect();
        end
      end
    join
  endtask

  // Places one image, runs all its tiles and decodes it with ffmpeg
  task run_image(hd_tb_job base_job, hd_tb_image image, bit decode = 1);
    hd_tb_job   jobs           [$];
    hd_tb_entry entries        [$];
    gen.place_image(base_job, image, mem);
    gen.expand(base_job, jobs);
    hd_tb_report::info({
                       "image ",
                       base_job.describe(),
                       $sformatf(" kind %s, %0d tiles", image.kind.name(), jobs.size())
                       });
    run_jobs(jobs, entries);
    if (decode) scoreboard.decode_image(base_job.name, image, entries);
  endtask

  // Several images through the queue at once, each decoded when all are done
  task run_images(hd_tb_job base_jobs[$], hd_tb_image images[$]);
    hd_tb_job   jobs   [$];
    hd_tb_entry entries[$];
    int         first  [$];
    foreach (base_jobs[i]) begin
      first.push_back(jobs.size());
      gen.place_image(base_jobs[i], images[i], mem);
      gen.expand(base_jobs[i], jobs);
      hd_tb_report::debug({"image ", base_jobs[i].describe()});
    end
    first.push_back(jobs.size());
    run_jobs(jobs, entries);
    foreach (base_jobs[i]) begin
      hd_tb_entry own[$];
      for (int k = first[i]; k < first[i+1]; k++) own.push_back(entries[k]);
      scoreboard.decode_image(base_jobs[i].name, images[i], own);
    end
  endtask

  // Images already placed and expanded: all tiles through the queue at
  // once, then each image decoded. first[i] is the first job of image i.
  task run_prepared(hd_tb_job jobs[$], int first[$], string names[$], hd_tb_image images[$]);
    hd_tb_entry entries[$];
    run_jobs(jobs, entries);
    foreach (images[i]) begin
      hd_tb_entry own[$];
      int last = (i + 1 < first.size()) ? first[i+1] : jobs.size();
      for (int k = first[i]; k < last; k++) own.push_back(entries[k]);
      scoreboard.decode_image(names[i], images[i], own);
    end
  endtask

  // Sizes through every layer with the budgets cleared, from a model of its
  // own, so the 97% rule knows the lossless size of each tile. The jobs of
  // one image are given in order, because later tiles need the main header.
  function void measure_full(hd_tb_job jobs[$]);
    hd_tb_ref probe = new(limits);
    probe.set_work_area(work_base, slot_size);
    foreach (jobs[i]) begin
      hd_tb_job    open_job = jobs[i].copy(jobs[i].name);
      int          fields       [FIELDS];
      int          words        [DESC_WORDS];
      hd_tb_expect expected;
      foreach (open_job.budget[l]) open_job.budget[l] = 0;
      open_job.to_fields(fields);
      hd_tb_desc_pack(fields, words);
      expected = probe.predict(open_job, words, mem);
      foreach (jobs[i].full_bytes[l]) jobs[i].full_bytes[l] = 0;
      foreach (expected.layer_bytes[l]) jobs[i].full_bytes[l] = expected.layer_bytes[l];
    end
  endfunction

  task finish();
    hd_tb_report::info($sformatf(
                       "%0d jobs checked, %0d bytes compared, %0d images decoded, %0d cycles",
                       scoreboard.checked,
                       scoreboard.compared_bytes,
                       scoreboard.decoded_images,
                       cycle
                       ));
    hd_tb_report::info($sformatf(
                       "port a: %0d reads %0d writes, port b: %0d reads %0d writes, %0d error responses",
                       a_slave.read_bursts,
                       a_slave.write_bursts,
                       b_slave.read_bursts,
                       b_slave.write_bursts,
                       a_slave.error_responses + b_slave.error_responses
                       ));
    scoreboard.summary();
    hd_tb_report::finish();
  endtask
endclass
