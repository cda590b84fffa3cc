// =============================================================================
// hd_tb_tests_grid.svh
// Tiles far out on the 32-bit reference grid
// =============================================================================

typedef class hd_tb_tests;

class hd_tb_tests_grid;
  hd_tb_tests tests;
  hd_tb_env   env;
  int         seed;

  // Work area of the directed cases: three slots of 4 KB
  localparam int unsigned GRID_WORK_BASE = 32'h4000_0000;
  localparam int unsigned GRID_SLOT_SIZE = 32'h0000_1000;

  function new(hd_tb_tests tests, hd_tb_env env, int seed);
    this.tests = tests;
    this.env   = env;
    this.seed  = seed;
  endfunction

  static task run(hd_tb_tests tests, hd_tb_env env, int seed, string name);
    hd_tb_tests_grid grid = new(tests, env, seed);
    grid.start(name != "grid_random" && name != "grid_model");
    case (name)
      "grid_precinct_x": grid.test_precinct(0);
      "grid_precinct_y": grid.test_precinct(1);
      "grid_last_x":     grid.test_last(0, 1);
      "grid_last_x0":    grid.test_last(0, 0);
      "grid_last_y":     grid.test_last(1, 1);
      "grid_last_y0":    grid.test_last(1, 0);
      "grid_column":     grid.test_column();
      "grid_hang_rpcl":  grid.test_hang(2);
      "grid_hang_pcrl":  grid.test_hang(3);
      "grid_hang_cprl":  grid.test_hang(4);
      "grid_random":     grid.test_random();
      "grid_model":      grid.test_model();
      default:           hd_tb_report::error({"unknown test ", name});
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Set-up
  // ---------------------------------------------------------------------------

  // The directed cases use the small work area; random far-grid images
  // keep the testbench's own
  task start(bit small_slots);
    if (small_slots) begin
      env.work_base = GRID_WORK_BASE;
      env.slot_size = GRID_SLOT_SIZE;
    end
    env.init();
    fork
      watch_ranges("a", env.a_vif);
      watch_ranges("b", env.b_vif);
    join_none
  endtask

  // One 8-bit unsigned 5/3 component with 4 x 4 blocks, one layer
  function hd_tb_job small_job(string name, int levels, int precinct);
    hd_tb_job job = new(name);
    job.ncomp = 1;
    env.gen.set_comp(job, 0, 8, 0, levels, 2, 2);
    for (int r = 0; r < 6; r++) begin
      job.comp[0].ppx[r] = precinct;
      job.comp[0].ppy[r] = precinct;
    end
    return job;
  endfunction

  // Image and tile grid on one axis, given in x and swapped into y
  function void set_axes(hd_tb_job job, bit vertical, int unsigned size, int unsigned origin,
                         int unsigned tile_size, int unsigned tile_origin, int unsigned other);
    if (!vertical) begin
      job.xsiz   = size;
      job.xosiz  = origin;
      job.xtsiz  = tile_size;
      job.xtosiz = tile_origin;
      job.ysiz   = other;
      job.yosiz  = 0;
      job.ytsiz  = other;
      job.ytosiz = 0;
    end else begin
      job.ysiz   = size;
      job.yosiz  = origin;
      job.ytsiz  = tile_size;
      job.ytosiz = tile_origin;
      job.xsiz   = other;
      job.xosiz  = 0;
      job.xtsiz  = other;
      job.xtosiz = 0;
    end
    job.count_tiles();
  endfunction

  // Every burst inside the region its client may touch: pixel reads in the
  // sources, codestream writes in the outputs, all else in the three slots
  task watch_ranges(string port, virtual hd_tb_axi_if vif);
    longint slots_end = longint'(env.work_base) + 3 * longint'(env.slot_size);
    forever begin
      @(vif.mon);
      if (vif.mon.arvalid && vif.mon.arready)
        check_range(port, "read", vif.mon.arid, vif.mon.araddr, vif.mon.arlen, slots_end);
      if (vif.mon.awvalid && vif.mon.awready)
        check_range(port, "write", vif.mon.awid, vif.mon.awaddr, vif.mon.awlen, slots_end);
    end
  endtask

  function void check_range(string port, string kind, int id, bit [31:0] addr, int len,
                            longint slots_end);
    longint first = addr;
    longint last = first + 16 * (len + 1);
    longint lo = env.work_base;
    longint hi = slots_end;
    string  area = "work area slots";
    if (port == "a" && kind == "read" && id == 0) begin
      lo   = env.gen.source_base;
      hi   = longint'(env.gen.source_base) + env.gen.source_limit + 64;
      area = "sources";
    end else if (port == "b" && kind == "write" && id == 16) begin
      lo   = env.gen.output_base;
      hi   = longint'(env.gen.output_base) + 256 * longint'(env.gen.output_span);
      area = "outputs";
    end
    if (first < lo || last > hi)
      hd_tb_report::error($sformatf(
                          "port %s %s ID %0d at 0x%08h, %0d beats, outside the %s 0x%08h to 0x%08h",
                          port,
                          kind,
                          id,
                          addr,
                          len + 1,
                          area,
                          lo,
                          hi - 1
                          ));
  endfunction

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------

  // A 4 x 4 tile of two blocks inside precinct 0x4000, where the precinct's
  // span in block cells crosses 2^16, no levels, 16 x 16 precincts
  task test_precinct(bit vertical);
    hd_tb_job job = small_job(vertical ? "grid_precinct_y" : "grid_precinct_x", 0, 4);
    set_axes(job, vertical, 32'h0004_000B, 32'h0004_0007, 16, 32'h0004_0003, 4);
    env.run_image(job, env.gen.make_image(job, IMG_NOISE));
  endtask

  // The grid's last code block: a 4 x 4 tile whose last sample is at
  // 2^32 - 1, 4 x 4 precincts
  task test_last(bit vertical, int levels);
    hd_tb_job job = small_job($sformatf("grid_last_%s%0d", vertical ? "y" : "x", levels), levels, 2);
    set_axes(job, vertical, 32'hFFFF_FFFF, 32'hFFFF_FFFB, 8, 32'hFFFF_FFF7, 4);
    env.run_image(job, env.gen.make_image(job, IMG_NOISE));
  endtask

  // A 31 x 8 tile in column 15 of 16, ending at 2^32 - 1, alone as the first
  // and last tile, then the whole image of sixteen tiles
  task test_column();
    hd_tb_job   base = small_job("grid_column", 0, 15);
    hd_tb_job   jobs   [$];
    hd_tb_job   single [$];
    hd_tb_entry entries[$];
    hd_tb_image image;
    base.comp[0].xcb = 3;
    base.comp[0].ycb = 3;
    set_axes(base, 0, 32'hFFFF_FFFF, 32'hFFFF_FE05, 32'h20, 32'hFFFF_FE00, 8);
    image = env.gen.make_image(base, IMG_SMOOTH, 12.0);
    env.gen.place_image(base, image, env.mem);
    env.gen.expand(base, jobs);
    if (jobs.size() != 16 || jobs[15].tx0() != 32'hFFFF_FFE0 || jobs[15].tx1() != 32'hFFFF_FFFF)
      hd_tb_report::error($sformatf("stimulus: %0d tiles, the last from 0x%08h to 0x%08h",
                                    jobs.size(), jobs[15].tx0(), jobs[15].tx1()));
    single.push_back(jobs[15].copy("grid_column.t15_alone"));
    single[0].first_tile = 1;
    single[0].last_tile  = 1;
    hd_tb_report::info({"tile 15 alone: ", single[0].describe()});
    env.run_jobs(single, entries);

    hd_tb_report::info({"image ", base.describe(), ", sixteen tiles"});
    env.run_jobs(jobs, entries);
    env.scoreboard.decode_image(base.name, image, entries);
  endtask

  // The tile of grid_last_x0 under a position-major order. The walk of
  // positions must end at the tile's last column, so a tile that never
  // completes fails on the job's cycle window, which is held to 30,000
  // clocks here, about fourteen times the tile's own time.
  task test_hang(int prog);
    hd_tb_job job = small_job($sformatf("grid_hang_p%0d", prog), 0, 2);
    job.prog = prog;
    set_axes(job, 0, 32'hFFFF_FFFF, 32'hFFFF_FFFB, 8, 32'hFFFF_FFF7, 4);
    env.stall_cycles = 30_000;
    env.run_image(job, env.gen.make_image(job, IMG_NOISE));
  endtask

  // ---------------------------------------------------------------------------
  // Random tiles over the whole grid
  // ---------------------------------------------------------------------------

  // One image a progression order, each with its offsets drawn over the
  // whole grid, through the queue together
  task test_random();
    hd_tb_random_job rj = new(env.limits);
    hd_tb_job        jobs  [$];
    int              first [$];
    string           names [$];
    hd_tb_image      images[$];
    process          proc;
    int              count = 5;
    int              value;

    void'($value$plusargs("images=%d", count));
    rj.tile_max    = 32;
    rj.samples_max = 2048;
    if ($value$plusargs("tile_max=%d", value)) rj.tile_max = value;
    if ($value$plusargs("samples_max=%d", value)) rj.samples_max = value;
    rj.far_grid = 1;
    if (env.rng.chance(50)) env.dram_cfg.randomize_knobs(env.rng);
    hd_tb_report::info({"DRAM ", env.dram_cfg.describe()});
    rj.srandom(seed);
    proc = process::self();
    proc.srandom(seed);
    void'($urandom(seed));
    for (int i = 0; i < count; i++) begin
      int tries = 1;
      while (!rj.randomize()) begin
        if (tries == 8) begin
          hd_tb_report::error($sformatf("randomize() failed %0d times for image %0d", tries, i));
          return;
        end
        tries++;
      end
      rj.prog = i % 5;
      if (rj.prog == 3) rj.tp_split = 0;
      rj.small_precincts = 1;
      tests.prepare_image(rj, $sformatf("g%0d_%0d", seed, i), jobs, first, names, images);
    end
    env.run_prepared(jobs, first, names, images);
  endtask

  // ---------------------------------------------------------------------------
  // Model against the decoders, without the encoder
  // ---------------------------------------------------------------------------

  // The model's codestreams of the directed cases and of random far-grid
  // images, decoded through the grid twin where a decoder needs it
  task test_model();
    hd_tb_random_job rj = new(env.limits);
    hd_tb_job        job;
    process          proc;
    int              count = 10;
    void'($value$plusargs("images=%d", count));

    job = small_job("grid_model_precinct", 0, 4);
    set_axes(job, 0, 32'h0004_000B, 32'h0004_0007, 16, 32'h0004_0003, 4);
    tests.model_decode(job, env.gen.make_image(job, IMG_NOISE));
    job = small_job("grid_model_last", 1, 2);
    set_axes(job, 1, 32'hFFFF_FFFF, 32'hFFFF_FFFB, 8, 32'hFFFF_FFF7, 4);
    tests.model_decode(job, env.gen.make_image(job, IMG_NOISE));
    job = small_job("grid_model_column", 0, 15);
    job.comp[0].xcb = 3;
    job.comp[0].ycb = 3;
    job.prog = 2;
    set_axes(job, 0, 32'hFFFF_FFFF, 32'hFFFF_FE05, 32'h20, 32'hFFFF_FE00, 8);
    tests.model_decode(job, env.gen.make_image(job, IMG_SMOOTH, 12.0));

    rj.tile_max    = 32;
    rj.samples_max = 2048;
    rj.far_grid    = 1;
    rj.srandom(seed);
    proc = process::self();
    proc.srandom(seed);
    void'($urandom(seed));
    for (int i = 0; i < count; i++) begin
      int tries = 1;
      while (!rj.randomize()) begin
        if (tries == 8) begin
          hd_tb_report::error($sformatf("randomize() failed %0d times for image %0d", tries, i));
          return;
        end
        tries++;
      end
      rj.prog = i % 5;
      if (rj.prog == 3) rj.tp_split = 0;
      rj.small_precincts = 1;
      rj.budget_kind = BUDGET_NONE;
      job = rj.make_template($sformatf("grid_model_%0d", i));
      rj.set_roi(job);
      hd_tb_report::info({"image ", rj.describe()});
      tests.model_decode(job, env.gen.make_image(job, rj.kind, real'(rj.noise)));
    end
  endtask
endclass
