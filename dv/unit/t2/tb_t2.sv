// =============================================================================
// tb_t2.sv
// Rate and packet stage testbench against the reference model
// =============================================================================

module tb_t2;

  import hd_pkg::*;
  import hd_model_pkg::*;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  hd_job_if job_rate ();
  hd_job_if job_t2 ();
  hd_axi_rd_if rd_rate ();
  hd_axi_rd_if rd_t2 ();
  hd_alloc_if alloc_rate ();
  hd_alloc_if alloc_t2 ();
  hd_pkt_if pkt ();
  hd_done_if done_rate ();

  hd_rate u_rate (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .job  (job_rate),
      .axi  (rd_rate),
      .alloc(alloc_rate),
      .done (done_rate)
  );

  hd_t2 u_t2 (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .job  (job_t2),
      .alloc(alloc_t2),
      .axi  (rd_t2),
      .pkt  (pkt)
  );

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  int unsigned     seed = 1;
  int              tiles = 4;
  int              stall_pct = 30;
  int              latency = 20;
  int              exact_latency = 0;
  int              port_bursts = 0;
  int              chain = 1;
  int              max_passes = 40;
  int              directed = 0;
  int              comps = 0;
  int              verbose = 0;
  int              reset_tile = -1;
  int              reset_delay = 3000;
  int              budgets = 0;
  int              budget_kind = -1;
  int              fill = 1;
  int              fill_check = 0;
  int              force_prog = -1;
  int              force_sop = -1;
  int              force_eph = -1;
  int              force_tp = -1;
  int              force_style = -1;
  int              force_every = -1;
  int              force_levels = -1;
  int              force_layers = -1;
  int              style_mask = 63;
  int              blocks_max = 600;
  int              model_only = 0;
  int              ones = 0;
  int              ff_headers = 0;
  int              records_check = 1;
  int              rate_bound = 0;
  int              cut_scan = 0;
  int              cut_shapes;
  int              grid = 0;
  int              small_tiles = 0;
  int              within_cache = 0;
  int              table_passes = 0;
  longint          limit = 4_000_000;

  // Count that tile 17's cut keeps: 0x1FF would end its header on 0xFF
  localparam int   CUT_COUNT = 'h1FE;
  localparam int   CACHE_PASSES = 8192;
  longint          cycle = 0;
  longint          packet_clocks = 0;

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------

  // xorshift64*, because Verilator does not apply $urandom(seed) to the
  // process that later draws the numbers
  longint unsigned rng_state;

  function automatic int unsigned next_random();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return 32'((rng_state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function automatic int unsigned rnd(int unsigned lo, int unsigned hi);
    return lo + (next_random() % (hi - lo + 1));
  endfunction

  // The sink's stalls draw from a generator of their own, so that the tiles
  // of a test do not depend on the design's clock count.
  longint unsigned stall_state;

  function automatic int unsigned stall_draw();
    stall_state ^= stall_state >> 12;
    stall_state ^= stall_state << 25;
    stall_state ^= stall_state >> 27;
    return 32'((stall_state * 64'h2545_F491_4F6C_DD1D) >> 32) % 100;
  endfunction

  function automatic void fail(string why);
    $display("TEST FAILED: %s", why);
    $fatal(1, why);
  endfunction

  // A missed clock bound is printed at once and fails the test at its end,
  // so that the model comparisons after it still run
  int bound_misses = 0;

  function automatic void late_fail(string why);
    $display("ERROR %s", why);
    bound_misses++;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > limit) fail("watchdog: no progress");
  end

  // ---------------------------------------------------------------------------
  // Memory
  // ---------------------------------------------------------------------------

  byte unsigned mem[longint unsigned];

  t2_mem #(
      .STREAM(1)
  ) u_mem_rate (
      .clk      (clk),
      .rst_n    (rst_n),
      .axi      (rd_rate),
      .stall_pct(stall_pct),
      .latency  (latency),
      .exact    (exact_latency != 0),
      .bursts   (port_bursts),
      .seed     (seed)
  );

  t2_mem #(
      .STREAM(2)
  ) u_mem_t2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .axi      (rd_t2),
      .stall_pct(stall_pct),
      .latency  (latency),
      .exact    (exact_latency != 0),
      .bursts   (port_bursts),
      .seed     (seed)
  );

  // ---------------------------------------------------------------------------
  // Allocation path: from hd_rate, or made by the testbench
  // ---------------------------------------------------------------------------

  logic                   tb_alloc_valid;
  logic      [15:0]       tb_every;
  logic      [15:0][16:0] tb_threshold;
  hd_token_t              tb_tok;
  logic      [ 4:0]       tb_parts;
  logic      [15:0][31:0] tb_part_bytes;
  logic                   tb_fill_valid;
  logic      [ 3:0]       tb_fill_layer;
  logic      [11:0]       tb_fill_block;
  logic      [ 7:0]       tb_fill_passes;
  logic      [23:0]       tb_fill_bytes;

  assign alloc_t2.valid      = chain ? alloc_rate.valid : tb_alloc_valid;
  assign alloc_t2.tok        = chain ? alloc_rate.tok : tb_tok;
  assign alloc_t2.every_pass = chain ? alloc_rate.every_pass : tb_every;
  assign alloc_t2.threshold  = chain ? alloc_rate.threshold : tb_threshold;
  assign alloc_t2.parts      = chain ? alloc_rate.parts : tb_parts;
  assign alloc_t2.part_bytes = chain ? alloc_rate.part_bytes : tb_part_bytes;
  assign alloc_t2.flags      = chain ? alloc_rate.flags : '0;
  assign alloc_rate.ready    = chain ? alloc_t2.ready : 1'b0;
  assign alloc_t2.fill_valid  = chain ? alloc_rate.fill_valid : tb_fill_valid;
  assign alloc_t2.fill_layer  = chain ? alloc_rate.fill_layer : tb_fill_layer;
  assign alloc_t2.fill_block  = chain ? alloc_rate.fill_block : tb_fill_block;
  assign alloc_t2.fill_passes = chain ? alloc_rate.fill_passes : tb_fill_passes;
  assign alloc_t2.fill_bytes  = chain ? alloc_rate.fill_bytes : tb_fill_bytes;
  assign alloc_rate.fill_ready = chain ? alloc_t2.fill_ready : 1'b1;

  // ---------------------------------------------------------------------------
  // Fill records of the rate stage
  // ---------------------------------------------------------------------------

  typedef struct {
    int layer;
    int block;
    int passes;
    int bytes;
  } fill_record_t;

  fill_record_t rate_records[$];

  always @(posedge clk)
    if (rst_n && chain && alloc_rate.fill_valid && alloc_rate.fill_ready)
      rate_records.push_back('{layer: int'(alloc_rate.fill_layer),
                               block: int'(alloc_rate.fill_block),
                               passes: int'(alloc_rate.fill_passes),
                               bytes: int'(alloc_rate.fill_bytes)});

  // ---------------------------------------------------------------------------
  // Rate-stage reads at the port
  // ---------------------------------------------------------------------------

  longint rate_job_taken;
  longint rate_first_address;
  longint rate_last_beat;
  int     rate_bursts;
  int     rate_beats;
  longint packet_first_address;
  int     packet_bursts;

  always @(posedge clk)
    if (rst_n) begin
      if (rd_rate.arvalid && rd_rate.arready) begin
        if (rate_bursts == 0) rate_first_address = cycle;
        rate_bursts++;
      end
      if (rd_t2.arvalid && rd_t2.arready) begin
        if (packet_bursts == 0) packet_first_address = cycle;
        packet_bursts++;
      end
      if (rd_rate.rvalid && rd_rate.rready) begin
        rate_last_beat = cycle;
        rate_beats++;
      end
    end

  // ---------------------------------------------------------------------------
  // Packet sink
  // ---------------------------------------------------------------------------

  byte unsigned got       [$];
  int           got_starts[$];
  int           plan_parts;
  int           plan_bytes[16];
  int           tile_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      pkt.ready      <= 1'b0;
      pkt.plan_ready <= 1'b0;
    end else begin
      if (pkt.plan_valid && pkt.plan_ready) begin
        if (plan_parts != 0) fail("second tile-part plan for one tile");
        if (pkt.plan_tok != hd_token_t'(tile_now))
          fail($sformatf("plan token %0d, tile %0d", pkt.plan_tok, tile_now));
        plan_parts = int'(pkt.plan_parts);
        for (int p = 0; p < 16; p++) plan_bytes[p] = int'(pkt.plan_bytes[p]);
      end
      if (pkt.valid && pkt.ready) begin
        if (pkt.count == 0 || pkt.count > 16) fail("packet beat count out of range");
        check_part_beat(got.size(), int'(pkt.count), pkt.part_start);
        if (pkt.part_start) got_starts.push_back(got.size());
        for (int i = 0; i < int'(pkt.count); i++) begin
          got.push_back(pkt.data[8*i+:8]);
          check_arrival();
        end
      end
      pkt.ready      <= stall_draw() >= stall_pct;
      pkt.plan_ready <= stall_draw() >= stall_pct;
    end
  end

  // The plan's sizes come from the rate stage's dry run, so a tile-part
  // start in the stream must fall exactly where they put one.
  function automatic void check_part_beat(int offset, int count, bit start);
    int at;
    bit boundary;
    if (plan_parts == 0) fail($sformatf("packet bytes at %0d before the tile-part plan", offset));
    at = 0;
    boundary = 0;
    for (int p = 0; p < plan_parts; p++) begin
      if (offset == at) boundary = 1;
      if (offset < at && offset + count > at)
        fail($sformatf("beat of bytes %0d to %0d crosses the start of planned tile-part %0d at %0d",
                       offset, offset + count - 1, p, at));
      at += plan_bytes[p];
    end
    if (offset + count > at)
      fail($sformatf("beat of bytes %0d to %0d beyond the planned %0d bytes", offset,
                     offset + count - 1, at));
    if (start != boundary)
      fail($sformatf("byte %0d: tile-part start %0d, the plan %s", offset, start,
                     boundary ? "starts a tile-part there" : "puts none there"));
  endfunction

  // ---------------------------------------------------------------------------
  // Tile under test and its model
  // ---------------------------------------------------------------------------

  hd_model_mem     model_mem;
  hd_model_coder   model_coder;
  hd_model_job     mjob;
  hd_model_tile    tile;
  hd_job_t         job;
  hd_slot_layout_t layout;

  int              layers;
  int              ncomp;
  int              prog;
  bit              sop;
  bit              eph;
  bit              tp_split;
  longint          tx0;
  longint          ty0;
  longint          tx1;
  longint          ty1;
  longint          xsiz;
  longint          ysiz;
  longint          xosiz;
  longint          yosiz;
  longint          xtsiz;
  longint          ytsiz;
  longint          xtosiz;
  longint          ytosiz;
  int              tile_col;
  int              tile_row;
  int              tiles_x;
  int              tiles_y;
  int              levels     [4];
  int              xcb        [4];
  int              ycb        [4];
  int              style      [4];
  int              ppx        [4] [6];
  int              ppy        [4] [6];
  bit              every_pass [16];
  int              threshold  [16];
  int unsigned     budget     [16];
  int              last_budget;

  fill_record_t    fill_records[$];
  int              fill_record_count;

  byte unsigned    want       [$];
  int              part_bytes [$];
  int              packet_at  [$];

  // statistics over the run
  int              fill_layers;
  int              fill_short;
  int              fill_excused    [fill_case_e];
  int              impossible_tiles;
  int              impossible_layers;
  int              step1_moves;
  int              step1_rounds;
  int              step1_fallbacks;
  int              step2_cuts;
  int              step2_trials;
  int              bound_increments;
  int              bound_check = 1;
  int              late_blocks;
  int              cut_passes;
  int              cut_segment_ends;
  int              cuts_in_rest;
  int              stuffed_endings;
  int              ff_budget_headers;
  int              budget_tiles;
  int              rate_records_seen;

  // Descriptor words as software writes them, for the model's job decoder
  function automatic void descriptor(ref logic [31:0] words[128]);
    foreach (words[i]) words[i] = '0;
    words[0]  = 32'(xsiz);
    words[1]  = 32'(ysiz);
    words[2]  = 32'(xosiz);
    words[3]  = 32'(yosiz);
    words[4]  = 32'(xtsiz);
    words[5]  = 32'(ytsiz);
    words[6]  = 32'(xtosiz);
    words[7]  = 32'(ytosiz);
    words[8]  = {16'(tile_row), 16'(tile_col)};
    words[9]  = {16'(tiles_y), 16'(tiles_x)};
    words[10] = 32'(ncomp) | (32'(prog) << 4) | (32'(layers) << 8) | (32'(sop) << 13) |
        (32'(eph) << 14) | (32'd1 << 15) | (32'd1 << 16) | (32'(tp_split) << 17);
    for (int l = 0; l < 16; l++) words[22+l] = budget[l];
    for (int c = 0; c < 4; c++) begin
      words[40+16*c] = 32'd8 | (32'(levels[c]) << 8) | (32'(xcb[c]) << 12) | (32'(ycb[c]) << 16) |
          (32'(style[c]) << 20) | (32'd2 << 28);
      for (int r = 0; r < 4; r++)
      words[43+16*c] |= (32'(ppx[c][r]) << (8 * r)) | (32'(ppy[c][r]) << (8 * r + 4));
      for (int r = 4; r < 6; r++)
      words[44+16*c] |= (32'(ppx[c][r]) << (8 * (r - 4))) | (32'(ppy[c][r]) << (8 * (r - 4) + 4));
    end
  endfunction

  function automatic void build_model();
    logic [31:0] words[128];
    descriptor(words);
    mjob = new(words);
    if (mjob.tx0 != tx0 || mjob.ty0 != ty0 || mjob.tx1 != tx1 || mjob.ty1 != ty1)
      fail($sformatf("model tile %0h %0h %0h %0h, testbench %0h %0h %0h %0h", mjob.tx0, mjob.ty0,
                     mjob.tx1, mjob.ty1, tx0, ty0, tx1, ty1));
    tile = new(mjob, model_mem, model_coder);
    tile.build_geometry();
    tile.build_precincts();
    tile.first_part_header = 14;
    tile.fill_steps = fill != 0;
    tile.check_bounds = bound_check != 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Tile geometry
  // ---------------------------------------------------------------------------

  function automatic void choose_geometry();
    ncomp = directed ? 1 : (comps != 0) ? comps : rnd(1, 3);
    tx0 = directed ? 0 : rnd(0, 40);
    ty0 = directed ? 0 : rnd(0, 40);
    tx1 = tx0 + ((directed == 3) ? 1024 : (directed == 8) ? 96 : (directed == 4) ? 8 :
                 (directed == 7) ? rnd(8, 40) : directed ? 4 : rnd(1, 40));
    ty1 = ty0 + ((directed == 3) ? 1024 : (directed == 8) ? 48 : (directed == 7) ? rnd(8, 40) :
                 directed ? 4 : rnd(1, 40));
    layers = (directed == 3 || directed == 8) ? 2 : (directed == 5 || directed == 7) ? 3 :
        directed ? 1 : rnd(1, 4);
    prog = (force_prog >= 0) ? force_prog : (directed && directed != 7) ? 0 : rnd(0, 4);
    sop = (force_sop >= 0) ? 1'(force_sop) : (directed == 7 || directed == 8) ? 1'b1 :
        directed ? 1'b0 : 1'(rnd(0, 1));
    eph = (force_eph >= 0) ? 1'(force_eph) : (directed == 7 || directed == 8) ? 1'b1 :
        directed ? 1'b0 : 1'(rnd(0, 1));
    tp_split = (force_tp >= 0) ? 1'(force_tp) : directed ? 1'b0 : 1'(rnd(0, 1));
    if (prog == 3) tp_split = 0;
    for (int c = 0; c < 4; c++) begin
      levels[c] = (directed && directed != 7) ? 0 : rnd(0, 3);
      xcb[c] = (directed == 3 || directed == 8) ? 4 : (directed == 4) ? 2 : rnd(2, 4);
      ycb[c] = (directed == 3 || directed == 8) ? 4 : (directed == 4) ? 2 : rnd(2, 4);
      style[c] = (force_style >= 0) ? force_style : rnd(0, 63);
      style[c] &= style_mask;
      if (directed == 1 || directed == 2 || directed == 4 || directed == 8) style[c] = 0;
      if (directed == 5 || directed == 6) style[c] = 1 << STYLE_TERMALL;
      for (int r = 0; r < 6; r++) begin
        ppx[c][r] = rnd((r == 0) ? 1 : 2, 6);
        ppy[c][r] = rnd((r == 0) ? 1 : 2, 6);
        if (rnd(0, 9) == 0) ppx[c][r] = 15;
        if (directed && directed != 7) ppx[c][r] = (directed == 8) ? 4 : (directed == 3) ? 15 : 6;
        if (directed && directed != 7) ppy[c][r] = (directed == 8) ? 4 : (directed == 3) ? 15 : 6;
      end
    end
    for (int l = 0; l < 16; l++) begin
      every_pass[l] = chain ? 1'b1 : 1'(rnd(0, 3) == 0);
      threshold[l]  = rnd(0, 65536);
      if (force_every >= 0) every_pass[l] = 1'(force_every);
      budget[l]     = 0;
      if (directed == 5) begin
        every_pass[l] = chain;
        threshold[l]  = 60_000 - 10_000 * l;
      end
    end
    if (small_tiles && !directed) small_geometry();
    if (force_layers > 0 && !directed) layers = force_layers;
    if (force_levels >= 0 && !directed) for (int c = 0; c < 4; c++) levels[c] = force_levels;
    if (directed >= 9) directed_geometry();
    single_tile_image();
    if (grid == 7) far_geometry();
    else if (grid != 0) grid_geometry();
  endfunction

  // Small tiles of two to four components at one to five levels
  function automatic void small_geometry();
    ncomp = (comps != 0) ? comps : rnd(2, 4);
    tx1 = tx0 + rnd(1, 16);
    ty1 = ty0 + rnd(1, 16);
    for (int c = 0; c < 4; c++) begin
      levels[c] = rnd(1, 5);
      xcb[c] = rnd(2, 3);
      ycb[c] = rnd(2, 3);
    end
  endfunction

  // The image is the tile, in tile column and row 0
  function automatic void single_tile_image();
    xsiz = tx1;
    ysiz = ty1;
    xosiz = tx0;
    yosiz = ty0;
    xtsiz = tx1;
    ytsiz = ty1;
    xtosiz = 0;
    ytosiz = 0;
    tile_col = 0;
    tile_row = 0;
    tiles_x = 1;
    tiles_y = 1;
  endfunction

  // Tile bounds of the encoder specification, section 1
  function automatic void tile_bounds();
    tx0 = (xtosiz + tile_col * xtsiz > xosiz) ? xtosiz + tile_col * xtsiz : xosiz;
    ty0 = (ytosiz + tile_row * ytsiz > yosiz) ? ytosiz + tile_row * ytsiz : yosiz;
    tx1 = (xtosiz + (tile_col + 1) * xtsiz < xsiz) ? xtosiz + (tile_col + 1) * xtsiz : xsiz;
    ty1 = (ytosiz + (tile_row + 1) * ytsiz < ysiz) ? ytosiz + (tile_row + 1) * ytsiz : ysiz;
  endfunction

  // Tiles far from the origin of the reference grid, one 4 x 4 block size
  // and one layer each:
  //  1 a 4 x 4 tile at x 0x40007 without levels, whose blocks are the second
  //    and third of precinct 0x4000 (16-sample precincts)
  //  2 tile 1 in y
  //  3 a 4 x 4 tile at one level with 4-sample precincts, ending at the last
  //    column of the grid, 0xFFFFFFFE
  //  4 tile 3 in y without levels
  //  5 a 31 x 8 tile of 8 x 8 blocks in tile column 15 of 16, from
  //    0xFFFFFFE0 to the end of the grid
  //  6 tile 3 without levels at the corner of the grid, in x and y, in the
  //    order of +prog
  function automatic void grid_geometry();
    bit in_y;
    ncomp = 1;
    layers = 1;
    prog = (force_prog >= 0) ? force_prog : 0;
    sop = (force_sop >= 0) ? 1'(force_sop) : 1'b0;
    eph = (force_eph >= 0) ? 1'(force_eph) : 1'b0;
    tp_split = (force_tp >= 0 && prog != 3) ? 1'(force_tp) : 1'b0;
    in_y = grid == 2 || grid == 4;
    for (int c = 0; c < 4; c++) begin
      levels[c] = (grid == 3) ? 1 : 0;
      xcb[c] = (grid == 5) ? 3 : 2;
      ycb[c] = xcb[c];
      style[c] = (force_style >= 0) ? force_style & style_mask : 0;
      for (int r = 0; r < 6; r++) begin
        ppx[c][r] = (grid <= 2) ? 4 : (grid == 5) ? 15 : 2;
        ppy[c][r] = ppx[c][r];
      end
    end
    if (force_levels >= 0) for (int c = 0; c < 4; c++) levels[c] = force_levels;
    single_tile_image();
    case (grid)
      1, 2: begin
        xsiz = 'h4000B;
        xosiz = 'h40007;
        xtosiz = 'h40003;
        xtsiz = 16;
        ysiz = 4;
        yosiz = 0;
        ytosiz = 0;
        ytsiz = 4;
      end
      5: begin
        xsiz = 'hFFFF_FFFF;
        xosiz = 'hFFFF_FE05;
        xtosiz = 'hFFFF_FE00;
        xtsiz = 'h20;
        tile_col = 15;
        tiles_x = 16;
        ysiz = 8;
        yosiz = 0;
        ytosiz = 0;
        ytsiz = 8;
      end
      default: begin
        xsiz = 'hFFFF_FFFF;
        xosiz = 'hFFFF_FFFB;
        xtosiz = 'hFFFF_FFF7;
        xtsiz = 8;
        ysiz = 4;
        yosiz = 0;
        ytosiz = 0;
        ytsiz = 4;
      end
    endcase
    if (grid == 6) begin
      ysiz = xsiz;
      yosiz = xosiz;
      ytosiz = xtosiz;
      ytsiz = xtsiz;
    end
    if (in_y) begin
      {xsiz, ysiz} = {ysiz, xsiz};
      {xosiz, yosiz} = {yosiz, xosiz};
      {xtosiz, ytosiz} = {ytosiz, xtosiz};
      {xtsiz, ytsiz} = {ytsiz, xtsiz};
    end
    tile_bounds();
  endfunction

  // The random tile moved anywhere on the 32-bit grid: just below a
  // multiple of 2^16, 2^20, 2^30 or 2^31 so that it crosses it, against the
  // end of the grid, or at a random place
  function automatic longint far_origin(longint size);
    longint top;
    longint boundary;
    top = 64'hFFFF_FFFF - size;
    case (rnd(0, 5))
      0: boundary = longint'(rnd(1, 'hFFFF)) << 16;
      1: boundary = longint'(rnd(1, 'hFFF)) << 20;
      2: boundary = longint'(rnd(1, 3)) << 30;
      3: boundary = longint'(1) << 31;
      4: return top - rnd(0, 3);
      default: return longint'(next_random()) % (top + 1);
    endcase
    boundary -= rnd(0, 32'(size));
    return (boundary > top) ? top : boundary;
  endfunction

  function automatic void far_geometry();
    longint width;
    longint height;
    width = tx1 - tx0;
    height = ty1 - ty0;
    tx0 = far_origin(width);
    ty0 = far_origin(height);
    tx1 = tx0 + width;
    ty1 = ty0 + height;
    single_tile_image();
    // the tile grid starts up to 64 samples before the image
    xtosiz = tx0 - longint'(rnd(0, 32'((tx0 < 64) ? tx0 : 64)));
    ytosiz = ty0 - longint'(rnd(0, 32'((ty0 < 64) ? ty0 : 64)));
    xtsiz = tx1 - xtosiz;
    ytsiz = ty1 - ytosiz;
  endfunction

  // Fill-step tiles: one component and one precinct per resolution, except
  // the three 1 x 6 components of directed tile 13. Tile 14 is the top-level
  // cover_layers_16 shape: 20 x 20, two levels, 8 x 8 blocks, sixteen layers.
  // Tile 15 is the first tile of the top-level constrained_s2: 10 x 26, RPCL
  // with SOP, one budgeted layer and a tile-part a resolution, levels 1, 1
  // and 5, so that six tile-parts hold packets of one, two or three
  // components.
  function automatic void directed_geometry();
    if (directed == 15) begin
      constrained_geometry();
      return;
    end
    if (directed == 16 || directed == 17) begin
      cut_geometry();
      return;
    end
    if (directed == 18 || directed == 19) begin
      roi_geometry();
      return;
    end
    if (directed == 21) begin
      load_geometry(1, 32, 32, 0);
      return;
    end
    if (directed == 22) begin
      load_geometry(4, 1, 8, 5);
      return;
    end
    ncomp = (directed == 13) ? 3 : 1;
    tx0 = 0;
    ty0 = 0;
    tx1 = (directed == 9 || directed == 10 || directed == 11) ? 32 : (directed == 12) ? 16 :
        (directed == 14) ? 20 : (directed == 20) ? 128 : 1;
    ty1 = (directed == 9) ? 24 : (directed == 10 || directed == 11) ? 32 : (directed == 12) ? 16 :
        (directed == 14) ? 20 : (directed == 20) ? 128 : 6;
    layers = (directed == 9 || directed == 10) ? 2 : (directed == 11) ? 12 :
        (directed == 12 || directed == 20) ? 1 : (directed == 14) ? 16 : 3;
    prog = (force_prog >= 0) ? force_prog : 0;
    sop = (force_sop >= 0) ? 1'(force_sop) : directed == 9;
    eph = (force_eph >= 0) ? 1'(force_eph) : directed == 9 || directed == 13;
    tp_split = (force_tp >= 0 && prog != 3) ? 1'(force_tp) : 1'b0;
    for (int c = 0; c < 4; c++) begin
      levels[c] = (directed == 9) ? 0 : (directed == 14) ? 2 : (directed == 20) ? 3 : 1;
      xcb[c] = (directed == 12 || directed == 14) ? 3 : (directed == 20) ? 4 : 2;
      ycb[c] = xcb[c];
      style[c] = (force_style >= 0) ? force_style & style_mask : 0;
      for (int r = 0; r < 6; r++) begin
        ppx[c][r] = 15;
        ppy[c][r] = 15;
      end
    end
  endfunction

  // Cut tiles of fill step 2: tile 16 is 8 x 8 at one level with 4 x 4
  // blocks (LL, HL, LH, HH), tile 17 one 4 x 4 block
  function automatic void cut_geometry();
    ncomp = 1;
    tx0 = 0;
    ty0 = 0;
    tx1 = (directed == 16) ? 8 : 4;
    ty1 = tx1;
    layers = (directed == 16) ? 3 : 2;
    prog = (force_prog >= 0) ? force_prog : 0;
    sop = (force_sop >= 0) ? 1'(force_sop) : 1'b0;
    eph = (force_eph >= 0) ? 1'(force_eph) : 1'b0;
    tp_split = 1'b0;
    for (int c = 0; c < 4; c++) begin
      levels[c] = (directed == 16) ? 1 : 0;
      xcb[c] = 2;
      ycb[c] = 2;
      style[c] = 0;
      for (int r = 0; r < 6; r++) begin
        ppx[c][r] = 15;
        ppy[c][r] = 15;
      end
    end
  endfunction

  // Tile 18 follows the top-level mid_constrained_s2 tile c2_0.t0: 47 x 33,
  // CPRL with SOP and a tile-part a component, one budgeted layer, levels 1,
  // 3 and 3, terminate-all in components 1 and 2, with 8 x 8 precincts (4 x 4
  // at resolution 0). Tile 19 has 8 x 8 blocks in every component and more
  // blocks inside the ROI, so that its passes exceed the pass cache.
  function automatic void roi_geometry();
    int shape[3][4] = '{'{1, 4, 3, 'h00}, '{3, 5, 4, 'h3d}, '{3, 5, 4, 'h2e}};
    ncomp = 3;
    tx0 = 0;
    ty0 = 0;
    tx1 = 47;
    ty1 = 33;
    layers = 1;
    prog = 4;
    sop = 1'b1;
    eph = 1'b0;
    tp_split = 1'b1;
    for (int c = 0; c < 4; c++) begin
      levels[c] = shape[c%3][0];
      xcb[c] = (directed == 19) ? 3 : shape[c%3][1];
      ycb[c] = (directed == 19) ? 3 : shape[c%3][2];
      style[c] = shape[c%3][3] & style_mask;
      for (int r = 0; r < 6; r++) begin
        ppx[c][r] = (r == 0) ? 2 : 3;
        ppy[c][r] = (r == 0) ? 2 : 3;
      end
    end
  endfunction

  // Tiles 21 and 22 have one layer without a budget, 4 x 4 blocks and one
  // precinct a resolution. Tile 21 follows the top-level ROI tile of the
  // pass-table load (32 x 32, no levels). Tile 22 is one column of eight
  // samples in four components at five levels, where only the LL block and
  // the LH blocks of levels 1 to 3 hold samples.
  function automatic void load_geometry(int comps, int width, int height, int level_count);
    ncomp = comps;
    tx0 = 0;
    ty0 = 0;
    tx1 = width;
    ty1 = height;
    layers = 1;
    prog = 0;
    sop = 1'b0;
    eph = 1'b0;
    tp_split = 1'b0;
    for (int c = 0; c < 4; c++) begin
      levels[c] = level_count;
      xcb[c] = 2;
      ycb[c] = 2;
      style[c] = 0;
      for (int r = 0; r < 6; r++) begin
        ppx[c][r] = 15;
        ppy[c][r] = 15;
      end
    end
  endfunction

  function automatic void constrained_geometry();
    int shape[3][4] = '{'{1, 2, 4, 'h2c}, '{1, 3, 6, 'h00}, '{5, 5, 3, 'h25}};
    ncomp = 3;
    tx0 = 0;
    ty0 = 0;
    tx1 = 10;
    ty1 = 26;
    layers = 1;
    prog = 2;
    sop = 1'b1;
    eph = 1'b0;
    tp_split = 1'b1;
    for (int c = 0; c < 4; c++) begin
      levels[c] = shape[c%3][0];
      xcb[c] = shape[c%3][1];
      ycb[c] = shape[c%3][2];
      style[c] = shape[c%3][3] & style_mask;
      for (int r = 0; r < 6; r++) begin
        ppx[c][r] = rnd((r == 0) ? 1 : 2, 6);
        ppy[c][r] = rnd((r == 0) ? 1 : 2, 6);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Synthetic blocks: pass tables and code bytes that keep the rules of the
  // lane's output (no 0xFF followed by a byte above 0x8F, no pass ending on
  // 0xFF, segment ends where the style flags put them)
  // ---------------------------------------------------------------------------

  function automatic bit ends_segment(int block_style, int pass, int passes);
    if (pass == passes - 1 || block_style[STYLE_TERMALL]) return 1;
    if (!block_style[STYLE_BYPASS]) return 0;
    return pass == 9 || (pass >= 10 && (pass - 10) % 3 != 0);
  endfunction

  function automatic void make_block(hd_model_block b);
    int length;
    int slope;
    int step;
    bit ff_rich;
    if ((directed >= 9 && directed < 14) || directed == 16 || directed == 17 || directed == 20) begin
      directed_block(b);
      return;
    end
    length = 0;
    slope = (directed == 5) ? 60_000 : rnd(20000, 65535);
    ff_rich = rnd(0, 3) == 0;
    b.passes = (rnd(0, 4) == 0) ? 0 : rnd(1, max_passes);
    b.zero_planes = rnd(0, 20);
    if (directed == 1 || directed == 6) begin
      b.passes = max_passes;
      b.zero_planes = 0;
    end
    if (directed == 2) begin
      b.passes = 1;
      b.zero_planes = 0;
    end
    if (directed == 4) begin
      b.passes = 1;
      b.zero_planes = 4;
    end
    if (directed == 5) begin
      b.passes = 6;
      b.zero_planes = 1;
    end
    if (directed == 7) b.passes = 0;
    if (directed == 8) begin
      b.passes = 20;
      b.zero_planes = rnd(0, 3);
    end
    // Mb + s of 48 to 50, one block in 16 (in 4 for tile 19) inside the
    // ROI, the others with 1 to 10 planes below the ROI's
    if (directed == 18 || directed == 19) begin
      b.zero_planes = (b.index % ((directed == 19) ? 4 : 16) == 0) ? rnd(0, 2) : rnd(40, 47);
      b.passes = min_int(max_passes, 3 * (rnd(48, 50) - b.zero_planes) - 2);
    end
    // Mb + s of 37 in the upper five block rows and Mb of 18 below, three
    // zero bit-planes (four in block 0), so 5,029 passes in all
    if (directed == 21) begin
      b.zero_planes = (b.index == 0) ? 4 : 3;
      b.passes = 3 * (((b.index < 40) ? 37 : 18) - b.zero_planes) - 2;
    end
    // Samples alternating between 0 and 255 down the column leave only the
    // level-1 LH coefficients, all 255: eight planes below two zero
    // bit-planes, so 22 passes in that block of each component and none
    // elsewhere
    if (directed == 22) begin
      b.zero_planes = 2;
      b.passes = (b.res == 5) ? 22 : 0;
    end
    b.area_overflow = 0;
    b.hull_points = 0;
    b.length = new[b.passes];
    b.term = new[b.passes];
    b.hull = new[b.passes];
    b.slope = new[b.passes];
    b.data.delete();
    for (int j = 0; j < b.passes; j++) begin
      step = rnd(0, 30);
      if (rnd(0, 19) == 0) step = rnd(100, 3000);
      if (directed == 1 || directed == 6) step = 1 + j % 3;
      if (directed == 2) step = 2047;
      if (directed == 4) step = (b.index == 0) ? 255 : 10;
      if (directed == 5) step = (j == 0) ? 5 : (j == 1) ? 200 : (j == 2) ? 3 : (j == 3) ? 1000 :
          (j == 4) ? 2 : 40;
      if (directed == 8) step = rnd(25, 45);
      if (ones) step = (1 << rnd(1, 6)) - 1;
      if (directed >= 18 && directed != 20) step = (rnd(0, 19) == 0) ? rnd(100, 400) : rnd(1, 40);
      if (directed == 22) step = rnd(1, 3);
      length += step;
      b.length[j] = length;
      b.term[j]   = ends_segment(b.style, j, b.passes);
      b.hull[j]   = (rnd(0, 1) == 1 || directed == 8) && slope > 1;
      if (directed == 5) b.hull[j] = j == 2 || j == 4 || j == 5;
      b.slope[j] = b.hull[j] ? slope : 0;
      if (b.hull[j]) begin
        b.hull_points++;
        slope -= (directed == 5) ? 10000 : rnd(1, slope / 4 + 1);
      end
    end
    code_bytes(b, ff_rich);
  endfunction

  function automatic void code_bytes(hd_model_block b, bit ff_rich);
    b.data.delete();
    for (int i = 0; i < b.final_length(); i++) begin
      byte unsigned v;
      v = ff_rich && rnd(0, 2) == 0 ? 8'hFF : 8'(next_random());
      if (i > 0 && b.data[i-1] == 8'hFF) v = 8'(rnd(0, 'h8F));
      b.data.push_back(v);
    end
    for (int j = 0; j < b.passes; j++)
    if (b.length[j] > 0 && b.data[b.length[j]-1] == 8'hFF) b.data[b.length[j]-1] = 8'h7F;
  endfunction

  // Passes of the given sizes, a hull point wherever the slope is not zero
  function automatic void set_passes(hd_model_block b, int sizes[$], int slopes[$]);
    int length;
    b.passes = sizes.size();
    b.zero_planes = rnd(0, 3);
    b.area_overflow = 0;
    b.hull_points = 0;
    b.length = new[b.passes];
    b.term = new[b.passes];
    b.hull = new[b.passes];
    b.slope = new[b.passes];
    length = 0;
    foreach (sizes[j]) begin
      length += sizes[j];
      b.length[j] = length;
      b.term[j] = ends_segment(b.style, j, b.passes);
      b.hull[j] = slopes[j] != 0;
      b.slope[j] = slopes[j];
      if (b.hull[j]) b.hull_points++;
    end
    code_bytes(b, rnd(0, 3) == 0);
  endfunction

  // Blocks of the fill-step tiles (block numbers of the encoder
  // specification, section 1.1, one precinct per resolution):
  //  9  48 blocks of one packet, each with a first pass of 20 bytes; block
  //     0 has a second pass of 1,000 bytes at a high slope and block 47 one
  //     of 9 bytes, which only fill step 1 can add to the empty layer-1
  //     packet
  //  10 a 32 x 32 tile at one level; resolution 0 takes its passes in the
  //     bisection, the first HL block has 1,000 bytes at a high slope, and
  //     HH block 54 has one pass of 9 bytes, first included by fill step 1
  //  11 the same, with twelve layers and block 54 included in layer 10
  //  12 the LL block with 120 passes of 2 to 4 bytes at low slopes, the HL
  //     block with 1,500 bytes, then 3,000 bytes that step 2 must cut
  //  13 three 1 x 6 components of up to three passes of 1 to 3 bytes
  //  16 LL and LH blocks taken by the bisection in layer 0, and an HL block
  //     whose first pass of 3,000 bytes step 2 must cut in layer 1
  //  17 one block of 2,100 bytes in layer 0, so Lblock is 12, and a pass of
  //     600 bytes that step 2 cuts in layer 1 with a 16-bit header
  //  20 a 128 x 128 tile at three levels with 16 x 16 blocks, so packets of
  //     1, 3, 12 and 48 blocks, each block with one pass above the first
  //     bisection threshold and a budget above the lossless size, so every
  //     threshold sweep after the first has no window to scan
  function automatic void directed_block(hd_model_block b);
    int sizes [$];
    int slopes[$];
    int slope;
    case (directed)
      16: begin
        if (b.index == 0) begin
          sizes = '{300};
          slopes = '{60_000};
        end
        if (b.index == 1) begin
          sizes = '{3000, 50};
          slopes = '{20_000, 10_000};
        end
        if (b.index == 2) begin
          sizes = '{200};
          slopes = '{50_000};
        end
      end
      17: begin
        sizes = '{2100, 600, 20};
        slopes = '{60_000, 30_000, 10_000};
      end
      9: begin
        sizes = '{20};
        slopes = '{60_000};
        if (b.index == 0) begin
          sizes = '{20, 1000, 10};
          slopes = '{60_000, 50_000, 20_000};
        end
        if (b.index == 47) begin
          sizes = '{20, 9};
          slopes = '{60_000, 30_000};
        end
      end
      10, 11: begin
        if (b.res == 0) begin
          sizes = '{20};
          slopes = '{60_000};
        end
        if (b.index == 16) begin
          sizes = '{1000, 10};
          slopes = '{40_000, 20_000};
        end
        if (b.index == 54) begin
          sizes = '{9};
          slopes = '{30_000};
        end
      end
      20: begin
        sizes = '{rnd(20, 60)};
        slopes = '{60_000};
      end
      12: begin
        if (b.index == 0) begin
          slope = 39_000;
          for (int j = 0; j < 120; j++) begin
            sizes.push_back(rnd(2, 4));
            slopes.push_back(slope);
            slope -= 100;
          end
        end
        // with cut_scan the HH block takes them, so that its length field
        // ends the packet header
        if (b.index == (cut_scan ? 3 : 1)) begin
          sizes = '{1500, 3000, 50};
          slopes = '{60_000, 40_000, 10_000};
        end
      end
      default: begin
        slope = rnd(20_000, 65_535);
        for (int j = rnd(0, 3); j > 0; j--) begin
          sizes.push_back(rnd(1, 3));
          slopes.push_back(rnd(0, 1) ? slope : 0);
          slope -= rnd(1, 5000);
        end
      end
    endcase
    set_passes(b, sizes, slopes);

    // no 0xFF before the counts that tile 17's cut may try
    if (directed == 17)
      for (int m = CUT_COUNT - 2; m <= CUT_COUNT + 1; m++)
      if (b.data[2100+m-1] == 8'hFF) b.data[2100+m-1] = 8'h11;
  endfunction

  // Pass tables and code bytes into the tile slot
  function automatic void place_blocks();
    byte unsigned    entries[$];
    longint unsigned at;
    int              longest;
    mem.delete();
    layout = '0;
    layout.blocks = 13'(tile.blocks.size());
    layout.table_base = 32'h0010_0000 + 16 * rnd(0, 255);

    // stride from the longest table, as a directed tile may pass max_passes
    longest = (table_passes > max_passes) ? table_passes : max_passes;
    foreach (tile.blocks[k]) if (tile.blocks[k].passes > longest) longest = tile.blocks[k].passes;
    layout.table_stride = 24'(16 + 16 * ((longest + 1) / 2));
    layout.code_base = 32'h0040_0000 + 16 * rnd(0, 255);
    layout.code_stride = 24'h8000;
    foreach (tile.blocks[k]) begin
      tile.blocks[k].pass_table(entries);
      at = layout.table_base + longint'(k) * layout.table_stride;
      foreach (entries[i]) mem[at+i] = entries[i];
      at = layout.code_base + longint'(k) * layout.code_stride;
      foreach (tile.blocks[k].data[i]) mem[at+i] = tile.blocks[k].data[i];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Allocation in the model
  // ---------------------------------------------------------------------------

  // Points of the testbench's own thresholds, for hd_t2 run alone
  function automatic void threshold_points();
    int point;
    foreach (tile.blocks[k]) begin
      point = 0;
      for (int l = 0; l < 16; l++) begin
        if (l < layers) begin
          if (every_pass[l]) point = tile.blocks[k].passes;
          else
            for (int p = 0; p < tile.blocks[k].passes; p++)
            if (tile.blocks[k].hull[p] && tile.blocks[k].slope[p] >= threshold[l] && p + 1 > point)
              point = p + 1;
        end
        tile.blocks[k].layer_end[l]   = point;
        tile.blocks[k].layer_bytes[l] = -1;
      end
    end
  endfunction

  // For hd_t2 run alone, the model's thresholds and one record for every
  // block whose point in a searched layer is not its threshold point, in the
  // order of that layer's packets
  function automatic void model_records();
    pkt_pos_t         order[$];
    hd_model_precinct prc;
    hd_model_block    blk;
    int               point;
    for (int l = 0; l < 16; l++) begin
      every_pass[l] = l > last_budget;
      threshold[l]  = (l < layers) ? tile.thresholds[l] : 0;
    end
    tile.progression(order);
    for (int l = 0; l <= last_budget; l++)
    foreach (order[i]) begin
      if (order[i].layer != l) continue;
      prc = tile.precincts[order[i].comp][order[i].res][order[i].precinct];
      for (int b = 0; b < prc.bands; b++)
      foreach (prc.blocks[b][j]) begin
        blk = tile.blocks[prc.blocks[b][j]];
        point = (l == 0) ? 0 : blk.layer_end[l-1];
        for (int p = 0; p < blk.passes; p++)
        if (blk.hull[p] && blk.slope[p] >= tile.thresholds[l] && p + 1 > point) point = p + 1;
        if (point == blk.layer_end[l] && blk.layer_bytes[l] < 0) continue;
        fill_records.push_back('{layer: l, block: blk.index, passes: blk.layer_end[l],
                                 bytes: blk.contribution_end(l)});
      end
    end
    fill_record_count += fill_records.size();
  endfunction

  // The rate stage's records against every block of a searched layer whose
  // model point is not its threshold point, in any order
  function automatic void check_records(int t);
    int want_records[string];
    int point;
    string key;
    hd_model_block blk;
    for (int l = 0; l <= last_budget; l++)
    foreach (tile.blocks[k]) begin
      blk = tile.blocks[k];
      point = (l == 0) ? 0 : blk.layer_end[l-1];
      for (int p = 0; p < blk.passes; p++)
      if (blk.hull[p] && blk.slope[p] >= tile.thresholds[l] && p + 1 > point) point = p + 1;
      if (point == blk.layer_end[l] && blk.layer_bytes[l] < 0) continue;
      key = $sformatf("layer %0d block %0d passes %0d bytes %0d", l, k, blk.layer_end[l],
                      blk.contribution_end(l));
      want_records[key] = 1;
    end
    foreach (rate_records[i]) begin
      key = $sformatf("layer %0d block %0d passes %0d bytes %0d", rate_records[i].layer,
                      rate_records[i].block, rate_records[i].passes, rate_records[i].bytes);
      if (!want_records.exists(key)) fail($sformatf("tile %0d: fill record %s, not in the model", t, key));
      want_records.delete(key);
    end
    foreach (want_records[key]) fail($sformatf("tile %0d: no fill record %s", t, key));
    rate_records_seen += rate_records.size();
  endfunction

  // Cumulative budgets of one of five kinds, made from the lossless size
  function automatic void choose_budgets();
    longint full;
    longint empty;
    int     kind;
    int     permille;
    for (int l = 0; l < 16; l++) budget[l] = 0;
    for (int l = 0; l < 16; l++) mjob.budget[l] = 0;
    tile.allocate();
    tile.packetize(layers);
    full = longint'(tile.bytes_through(layers - 1));
    empty = longint'(tile.packets.size() / layers) * (1 + (sop ? 6 : 0) + (eph ? 2 : 0));
    kind = (budget_kind >= 0) ? budget_kind : rnd(0, 9);
    if (directed == 8) begin
      budget[0] = 10_000;
      budget[1] = 10_100;
    end else if (directed == 14) begin
      // sixteen budgets 0.4 octaves apart, as in the top-level perf_lossy
      for (int l = 0; l < layers; l++)
        budget[l] = 32'(1 + int'(0.95 * real'(full) * (2.0 ** (-0.4 * (layers - 1 - l)))));
    end else if ((directed >= 9 && directed != 15 && directed < 18) || directed == 20) begin
      directed_budgets();
    end else if (kind == 2) begin
      // tight: every layer between 85% and 100% of the lossless size
      permille = 850;
      for (int l = 0; l < layers; l++) begin
        permille = rnd(permille, permille + 150 / layers);
        budget[l] = 32'(1 + full * permille / 1000);
      end
    end else if (kind == 3) begin
      // close pairs: each budget a little above the one before
      budget[0] = 32'(1 + full * rnd(100, 700) / 1000);
      for (int l = 1; l < layers; l++) budget[l] = budget[l-1] + 32'(rnd(0, 32'(2 * empty + 4)));
    end else begin
      // loose: a few percent to the whole size, some layers without budget
      permille = 0;
      for (int l = 0; l < layers; l++) begin
        permille = rnd(permille + 1, permille + 1 + 1000 / layers);
        if (rnd(0, 3) != 0) budget[l] = 32'(1 + full * permille / 1000);
      end
      if (rnd(0, 1) == 0 || kind == 1) budget[layers-1] = 32'(1 + full * permille / 1000);
      if (kind == 0) budget[0] = rnd(1, 6);
      if (kind == 1) budget[layers-1] = 32'(full + rnd(0, 200));
    end
    for (int l = 1; l < layers; l++)
    if (budget[l] != 0)
      for (int j = 0; j < l; j++) if (budget[j] > budget[l]) budget[l] = budget[j];
    for (int l = 0; l < 16; l++) mjob.budget[l] = budget[l];
    last_budget = -1;
    for (int l = 0; l < layers; l++) if (budget[l] != 0) last_budget = l;
  endfunction

  // Budgets of the fill-step tiles, from exact totals of the model at the
  // points that the bisection must choose: every first pass of tile 9 and
  // the resolution-0 passes of tiles 10 and 11. The layers that fill step 1
  // must fill get room for one small contribution. Layer 10 of tile 11 gets
  // more, because the bound charges l + 1 bits to every block of a packet
  // that is not yet open.
  function automatic void directed_budgets();
    int point;
    foreach (tile.blocks[k])
    for (int l = 0; l < 16; l++) begin
      point = (directed == 9 || directed == 20 || tile.blocks[k].res == 0) ? 1 : 0;
      if (directed == 16) point = (k != 1) ? 1 : 0;
      tile.blocks[k].layer_end[l] = min_int(point, tile.blocks[k].passes);
      tile.blocks[k].layer_bytes[l] = -1;
    end
    case (directed)
      9: begin
        budget[0] = 32'(tile.tile_total(0));
        budget[1] = 32'(tile.tile_total(1) + 40);
      end
      10: budget[0] = 32'(tile.tile_total(0) + 60);
      11: begin
        for (int l = 0; l < 10; l++) budget[l] = 32'(tile.tile_total(l));
        budget[10] = 32'(tile.tile_total(10) + 150);
      end
      12: budget[0] = cut_scan ? rnd(4388, 4400) : 3000;
      16: begin
        budget[0] = 32'(tile.tile_total(0));
        budget[1] = 32'(tile.tile_total(1) + 1000);
      end
      17: begin
        budget[0] = 32'(tile.tile_total(0));
        tile.blocks[0].layer_end[1] = 2;
        tile.blocks[0].layer_bytes[1] = tile.blocks[0].length_at(1) + CUT_COUNT;
        budget[1] = 32'(tile.tile_total(1) + 1);
      end
      20: budget[0] = 32'(tile.tile_total(0) + 1000);
      default: begin
        budget[0] = 33;
        budget[1] = 38;
        budget[2] = 72;
      end
    endcase
  endfunction

  // Every budget held, except in an impossible layer, and 97% of it reached
  // where the lossless size is larger, except in the cases of the
  // specification's fill table, whose name is printed
  function automatic void check_budgets(int t);
    longint unsigned got_bytes;
    string           text;
    for (int l = 0; l < layers; l++) begin
      step1_moves += tile.fill1_moves[l];
      step1_rounds += tile.fill1_rounds[l];
      step1_fallbacks += tile.fill1_fallback[l];
      step2_cuts += tile.fill2_cut[l] >= 0;
      step2_trials += tile.fill2_trials[l];
      if (budget[l] == 0) continue;
      got_bytes = tile.bytes_through(l);
      if (tile.layer_impossible[l]) begin
        impossible_layers++;
        continue;
      end
      if (got_bytes > budget[l])
        fail($sformatf("tile %0d layer %0d: model allocates %0d bytes over a budget of %0d", t, l,
                       got_bytes, budget[l]));
      if (tile.lossless_bytes[l] <= budget[l]) continue;
      fill_layers++;
      if (got_bytes * 100 >= longint'(budget[l]) * 97) continue;
      text = $sformatf("tile %0d layer %0d: %0d of %0d budget bytes (%0d per mille), lossless %0d",
                       t, l, got_bytes, budget[l], got_bytes * 1000 / budget[l],
                       tile.lossless_bytes[l]);
      case (tile.fill_case[l])
        FILL_LATER_BUDGET, FILL_HEADER_BITS, FILL_TERMINATED, FILL_SIXTEEN, FILL_CUT_REST, FILL_CUT_HEADER,
            FILL_CUT_COUNT: begin
          if (!fill_excused.exists(tile.fill_case[l])) fill_excused[tile.fill_case[l]] = 0;
          fill_excused[tile.fill_case[l]]++;
          $display("%s, excused: %s (%s)", text, fill_case_text(tile.fill_case[l]),
                   tile.fill_note[l]);
        end
        default: begin
          fill_short++;
          $display("%s, no case of the fill table: %s (%s)", text,
                   fill_case_text(tile.fill_case[l]), tile.fill_note[l]);
        end
      endcase
    end
  endfunction

  function automatic string fill_case_text(fill_case_e fill_case);
    case (fill_case)
      FILL_LATER_BUDGET: return "a later budget leaves too little room";
      FILL_HEADER_BITS:  return "one more contribution costs more than the room left";
      FILL_TERMINATED:   return "only whole terminated passes can be taken";
      FILL_SIXTEEN:      return "no cut pass covers the gap and sixteen whole-pass trials do not close it";
      FILL_CUT_REST:     return "the cut count ends inside the rest of an earlier cut pass";
      FILL_CUT_HEADER:   return "the cut block's own header growth takes the gap";
      FILL_CUT_COUNT:    return "the cut count of step 2 leaves room or does not fit";
      FILL_LAST_PASS:    return "a block's last pass cannot be cut before the last layer";
      FILL_STEP_FITS:    return "a block's smallest step still fits";
      default:           return "filled";
    endcase
  endfunction

  // Expected stream, tile-part sizes and counts of what the tile exercised
  function automatic void expect_stream();
    int last;
    want.delete();
    part_bytes.delete();
    packet_at.delete();
    foreach (tile.packets[i]) begin
      if (tile.packets[i].layer <= last_budget && header_holds_ff(tile.packets[i])) ff_budget_headers++;
      packet_at.push_back(want.size());
      foreach (tile.packets[i].header[j]) want.push_back(tile.packets[i].header[j]);
      foreach (tile.packets[i].body[j]) want.push_back(tile.packets[i].body[j]);
      if (tile.packets[i].header.size() >= 2 + (eph ? 2 : 0) &&
          tile.packets[i].header[tile.packets[i].header.size()-1-(eph?2:0)] == 8'h00 &&
          tile.packets[i].header[tile.packets[i].header.size()-2-(eph?2:0)] == 8'hFF)
        stuffed_endings++;
    end
    for (int p = 0; p < tile.tile_parts; p++) begin
      last = (p + 1 < tile.tile_parts) ? tile.part_first[p+1] : tile.packets.size();
      part_bytes.push_back(0);
      for (int i = tile.part_first[p]; i < last; i++)
      part_bytes[p] += tile.packets[i].header.size() + tile.packets[i].body.size();
    end
    foreach (tile.blocks[k]) begin
      if (tile.blocks[k].first_layer > 0 && tile.blocks[k].first_layer < 16) late_blocks++;
      for (int l = 0; l < layers; l++) begin
        if (tile.blocks[k].layer_bytes[l] < 0) continue;
        cut_passes++;
        if (tile.blocks[k].layer_bytes[l] <= tile.blocks[k].length_at(tile.blocks[k].layer_end[l]-1))
          cuts_in_rest++;
        if (tile.blocks[k].term[tile.blocks[k].layer_end[l]-1]) cut_segment_ends++;
      end
    end
  endfunction

  // A header byte of 0xFF, SOP and EPH left out
  function automatic bit header_holds_ff(hd_model_packet pkt);
    int first;
    int last;
    first = sop ? 6 : 0;
    last = pkt.header.size() - (eph ? 2 : 0);
    for (int i = first; i < last; i++) if (pkt.header[i] == 8'hFF) return 1;
    return 0;
  endfunction

  function automatic void make_tile(int t);
    int tries;
    tries = 0;
    do begin
      choose_geometry();
      build_model();
      tries++;
    end while ((tile.blocks.size() > (budgets ? 60 : blocks_max) || tile.tag_nodes > 1200) &&
               tries < 50 && directed != 3 && directed < 9);
    if (directed == 3 && (tile.blocks.size() != 4096 || tile.tag_nodes != 5461))
      fail($sformatf("full tile has %0d blocks and %0d nodes", tile.blocks.size(),
                     tile.tag_nodes));

    // descriptor of the rate and packet stages
    job = '0;
    job.xsiz = 32'(xsiz);
    job.ysiz = 32'(ysiz);
    job.xosiz = 32'(xosiz);
    job.yosiz = 32'(yosiz);
    job.xtsiz = 32'(xtsiz);
    job.ytsiz = 32'(ytsiz);
    job.xtosiz = 32'(xtosiz);
    job.ytosiz = 32'(ytosiz);
    job.tile_col = 16'(tile_col);
    job.tile_row = 16'(tile_row);
    job.tiles_x = 16'(tiles_x);
    job.tiles_y = 16'(tiles_y);
    job.tile_index = 16'(tile_row * tiles_x + tile_col);
    job.ncomp = 3'(ncomp);
    job.prog = hd_prog_e'(prog);
    job.layers = 5'(layers);
    job.sop = sop;
    job.eph = eph;
    job.first_tile = 1'b1;
    job.last_tile = 1'b1;
    job.tp_split = tp_split;
    job.tx0 = 32'(tx0);
    job.ty0 = 32'(ty0);
    job.tx1 = 32'(tx1);
    job.ty1 = 32'(ty1);
    for (int c = 0; c < ncomp; c++) begin
      job.comp[c].precision = 5'd8;
      job.comp[c].guard = 3'd2;
      job.comp[c].levels = 3'(levels[c]);
      job.comp[c].xcb = 4'(xcb[c]);
      job.comp[c].ycb = 4'(ycb[c]);
      job.comp[c].style = STYLE_W'(style[c]);
      for (int r = 0; r < 6; r++) job.comp[c].precincts[r] = {4'(ppy[c][r]), 4'(ppx[c][r])};
    end

    foreach (tile.blocks[k]) make_block(tile.blocks[k]);
    place_blocks();
    if (directed == 22 && (tile.blocks.size() != 16 || tile_passes() != 88))
      fail($sformatf("short-load tile has %0d blocks and %0d passes", tile.blocks.size(),
                     tile_passes()));
    if (within_cache && tile_passes() > CACHE_PASSES)
      fail($sformatf("tile %0d holds %0d passes, beyond the pass cache", t, tile_passes()));

    fill_records.delete();
    if (budgets) begin
      choose_budgets();
      for (int l = 0; l < 16; l++) job.budget[l] = budget[l];
      tile.allocate();
      bound_increments += tile.bound_increments;
      budget_tiles++;
      if (tile.budget_impossible) impossible_tiles++;
      if (!chain) model_records();
    end else if (chain) begin
      last_budget = -1;
      tile.allocate();
    end else begin
      last_budget = -1;
      threshold_points();
    end
    tile.packetize(layers);
    if (budgets) check_budgets(t);
    if (directed >= 9) check_fill_shape();
    expect_stream();
  endfunction

  // ---------------------------------------------------------------------------
  // Checks of one tile
  // ---------------------------------------------------------------------------

  task automatic check_allocation(int t);
    for (int l = 0; l < layers; l++) begin
      if (alloc_rate.every_pass[l] != (l > last_budget))
        fail($sformatf("tile %0d layer %0d: every-pass flag %0d, model %0d", t, l,
                       alloc_rate.every_pass[l], l > last_budget));
      if (l <= last_budget && int'(alloc_rate.threshold[l]) != tile.thresholds[l])
        fail($sformatf("tile %0d layer %0d: threshold %0d, model %0d", t, l,
                       alloc_rate.threshold[l], tile.thresholds[l]));
    end
    if (done_rate.result.flags[FLAG_BUDGET_IMPOSSIBLE] != tile.budget_impossible)
      fail($sformatf("tile %0d: impossible-budget flag %0d, model %0d", t,
                     done_rate.result.flags[FLAG_BUDGET_IMPOSSIBLE], tile.budget_impossible));
    if (alloc_rate.flags != done_rate.result.flags) fail("allocation and completion flags differ");
    if (directed == 20) check_sweep_bound(t);
  endtask

  // ---------------------------------------------------------------------------
  // Sweep clocks of the rate stage
  // ---------------------------------------------------------------------------

  // Clocks of each threshold sweep, from its start to its total. The first
  // sweep of directed tile 20 scans every block's window, and later ones
  // scan none, so they are held to the cost of a walk without windows.
  localparam int SWEEP_FIXED = 25;

  int unsigned sweep_clocks;
  int unsigned sweep_index;
  int unsigned sweep_worst;
  bit          sweep_timed;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_timed <= 1'b0;
      sweep_index <= 0;
      sweep_worst <= 0;
    end else if (job_rate.valid && job_rate.ready) begin
      sweep_timed <= 1'b0;
      sweep_index <= 0;
      sweep_worst <= 0;
    end else if (u_rate.sweep_go) begin
      sweep_timed  <= u_rate.sweep == hd_rate_pkg::SWEEP_THRESHOLD;
      sweep_clocks <= 1;
    end else if (sweep_timed) begin
      sweep_clocks <= sweep_clocks + 1;
      if (u_rate.sweep_done) begin
        sweep_timed <= 1'b0;
        sweep_index <= sweep_index + 1;
        if (sweep_index > 0 && sweep_clocks + 1 > sweep_worst) sweep_worst <= sweep_clocks + 1;
      end
    end
  end

  function automatic void check_sweep_bound(int t);
    int blocks;
    int packets;
    int bound;
    blocks  = tile.blocks.size();
    packets = tile.packets.size() / layers;
    bound   = blocks + 2 * packets + SWEEP_FIXED;
    $display("tile %0d: %0d threshold sweeps, the longest after the first %0d clocks, bound %0d (%0d blocks, %0d packets)",
             t, sweep_index, sweep_worst, bound, blocks, packets);
    if (sweep_index != 16) fail($sformatf("tile %0d: %0d threshold sweeps, want 16", t, sweep_index));
    if (int'(sweep_worst) > bound)
      late_fail($sformatf("tile %0d: threshold sweep of %0d clocks, bound %0d", t, sweep_worst, bound));
  endfunction

  // No 0xFF followed by a byte above 0x8F except the SOP and EPH markers, and
  // no tile-part ending on 0xFF, where the next marker would follow
  function automatic void check_markers(int t);
    bit marker[int];
    int at;
    foreach (tile.packets[i]) begin
      // Nsop may hold 0xFF, which the segment's length makes safe
      if (sop) for (int j = 0; j < 6; j++) marker[packet_at[i]+j] = 1;
      if (eph) marker[packet_at[i]+tile.packets[i].header.size()-2] = 1;
    end
    for (int i = 0; i + 1 < got.size(); i++)
    if (got[i] == 8'hFF && got[i+1] > 8'h8F && !marker.exists(i)) begin
      int packet;
      packet = 0;
      while (packet + 1 < packet_at.size() && packet_at[packet+1] <= i) packet++;
      fail($sformatf("tile %0d byte %0d (packet %0d byte %0d, header %0d bytes): 0xFF followed by %02x",
                     t, i, packet, i - packet_at[packet], tile.packets[packet].header.size(),
                     got[i+1]));
    end
    at = 0;
    foreach (part_bytes[p]) begin
      at += part_bytes[p];
      if (at > 0 && got[at-1] == 8'hFF) fail($sformatf("tile %0d: tile-part %0d ends on 0xFF", t, p));
    end
  endfunction

  // Tile, layers, records, blocks and packets of the model, by verbosity
  function automatic void show_tile(int t);
    if (verbose)
      $display("tile %0d: box %0h %0h %0h %0h, %0d comps, prog %0d, layers %0d, sop %0d eph %0d tp %0d, %0d blocks, %0d packets, %0d bytes",
               t, tx0, ty0, tx1, ty1, ncomp, prog, layers, sop, eph, tp_split, tile.blocks.size(),
               tile.packets.size(), want.size());
    if (verbose > 1)
      for (int l = 0; l < layers; l++)
        $display("layer %0d: budget %0d effective %0d lossless %0d threshold %0d bytes %0d", l,
                 budget[l], tile.effective_budget[l], tile.lossless_bytes[l], tile.thresholds[l],
                 tile.bytes_through(l));
    if (verbose > 2) begin
      foreach (fill_records[i])
        $display("record layer %0d block %0d passes %0d bytes %0d", fill_records[i].layer,
                 fill_records[i].block, fill_records[i].passes, fill_records[i].bytes);
      if (verbose > 3)
        foreach (tile.blocks[k]) begin
          string text;
          text = "";
          for (int p = 0; p < tile.blocks[k].passes; p++)
            text = {text, $sformatf(" %0d%s%s", tile.blocks[k].length[p],
                                    tile.blocks[k].term[p] ? "t" : "",
                                    tile.blocks[k].hull[p] ? "h" : "")};
          $display("block %0d style %0d ends %0d %0d %0d %0d:%s", k, tile.blocks[k].style,
                   tile.blocks[k].layer_end[0], tile.blocks[k].layer_end[1],
                   tile.blocks[k].layer_end[2], tile.blocks[k].layer_end[3], text);
        end
      foreach (tile.packets[i]) begin
        $display("packet %0d: layer %0d res %0d comp %0d precinct %0d, header %0d bytes", i,
                 tile.packets[i].layer, tile.packets[i].res, tile.packets[i].comp,
                 tile.packets[i].precinct, tile.packets[i].header.size());
        foreach (tile.packets[i].body_block[j])
          $display("  block %0d: bytes %0d at %0d", tile.packets[i].body_block[j],
                   tile.packets[i].body_length[j], tile.packets[i].body_offset[j]);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // One tile through both stages, compared with the model
  // ---------------------------------------------------------------------------

  task automatic run_tile(int t);
    longint began;
    longint packet_began;
    longint packet_ended;
    longint rate_began;
    longint rate_clocks;
    began = cycle;
    rate_clocks = 0;
    show_tile(t);
    got.delete();
    got_starts.delete();
    plan_parts = 0;
    tile_now = t;
    rate_records.delete();

    if (chain) begin
      job_rate.job    <= job;
      job_rate.layout <= layout;
      job_rate.tok    <= hd_token_t'(t);
      job_rate.valid  <= 1'b1;
      do @(negedge clk); while (!job_rate.ready);
      rate_began = cycle;
      rate_job_taken = cycle;
      rate_bursts = 0;
      rate_beats = 0;
      packet_bursts = 0;
      @(posedge clk);
      job_rate.valid <= 1'b0;
    end else begin
      // records are driven at the falling edge, where fill_ready is settled
      foreach (fill_records[i]) begin
        while (rnd(0, 99) < stall_pct) begin
          @(negedge clk);
          tb_fill_valid = 1'b0;
        end
        @(negedge clk);
        tb_fill_layer  = 4'(fill_records[i].layer);
        tb_fill_block  = 12'(fill_records[i].block);
        tb_fill_passes = 8'(fill_records[i].passes);
        tb_fill_bytes  = 24'(fill_records[i].bytes);
        tb_fill_valid  = 1'b1;
        while (!alloc_t2.fill_ready) @(negedge clk);
      end
      if (fill_records.size() > 0) begin
        @(negedge clk);
        tb_fill_valid = 1'b0;
        @(posedge clk);
      end
      for (int l = 0; l < 16; l++) tb_every[l] <= every_pass[l];
      for (int l = 0; l < 16; l++) tb_threshold[l] <= 17'(threshold[l]);
      tb_parts <= 5'(part_bytes.size());
      for (int p = 0; p < 16; p++) tb_part_bytes[p] <= (p < part_bytes.size()) ? part_bytes[p] : 0;
      tb_tok         <= hd_token_t'(t);
      tb_alloc_valid <= 1'b1;
      do @(negedge clk); while (!alloc_t2.ready);
      @(posedge clk);
      tb_alloc_valid <= 1'b0;
    end

    // the rate stage's result first, then the packet stage
    if (chain) begin
      done_rate.ready <= 1'b1;
      do @(negedge clk); while (!done_rate.valid);
      rate_clocks = cycle - rate_began;
      check_allocation(t);
      if (records_check) check_records(t);
      check_rate_clocks(t, rate_clocks);
      if (alloc_rate.parts != 5'(part_bytes.size()))
        fail($sformatf("dry run: %0d tile-parts, model %0d", alloc_rate.parts, part_bytes.size()));
      foreach (part_bytes[p])
      if (alloc_rate.part_bytes[p] != part_bytes[p])
        fail($sformatf("dry run: tile-part %0d has %0d bytes, model %0d", p,
                       alloc_rate.part_bytes[p], part_bytes[p]));
      @(posedge clk);
      done_rate.ready <= 1'b0;
    end
    job_t2.job    <= job;
    job_t2.layout <= layout;
    job_t2.tok    <= hd_token_t'(t);
    job_t2.valid  <= 1'b1;
    do @(negedge clk); while (!job_t2.ready);
    packet_began = cycle;
    @(posedge clk);
    job_t2.valid <= 1'b0;

    // every byte, then nothing more for a while
    while (got.size() < want.size()) @(posedge clk);
    packet_ended = cycle;
    packet_clocks += packet_ended - packet_began;
    if (chain && rate_bound && packet_bursts > 0)
      $display("tile %0d: %0d clocks from the rate stage's first read address to the packet stage's, %0d of them after the rate stage's result",
               t, packet_first_address - rate_first_address,
               packet_first_address - rate_began - rate_clocks);
    repeat (200) @(posedge clk);
    if (got.size() != want.size())
      fail($sformatf("tile %0d: %0d bytes, model %0d", t, got.size(), want.size()));
    foreach (want[i])
    if (got[i] != want[i]) begin
      int packet;
      packet = 0;
      while (packet + 1 < packet_at.size() && packet_at[packet+1] <= i) packet++;
      fail($sformatf("tile %0d packet %0d byte %0d: %02x, model %02x", t, packet,
                     i - packet_at[packet], got[i], want[i]));
    end
    if (got_starts.size() != part_bytes.size()) fail("tile-part starts");
    begin
      automatic int planned = 0;
      for (int p = 0; p < plan_parts; p++) planned += plan_bytes[p];
      if (planned != got.size())
        fail($sformatf("tile %0d: %0d bytes in the stream, %0d in the tile-part plan", t,
                       got.size(), planned));
    end
    begin
      automatic int at = 0;
      foreach (part_bytes[p]) begin
        if (got_starts[p] != at)
          fail($sformatf("tile-part %0d starts at %0d, model %0d", p, got_starts[p], at));
        at += part_bytes[p];
      end
    end
    check_markers(t);
    check_directed();
    $display("tile %0d: prog %0d, %0d blocks, %0d passes, %0d packets, %0d tile-parts, %0d bytes match, %0d clocks, rate stage %0d, packet stage %0d",
             t, prog, tile.blocks.size(), tile_passes(), tile.packets.size(), part_bytes.size(),
             want.size(), cycle - began, rate_clocks, packet_ended - packet_began);
  endtask

  // ---------------------------------------------------------------------------
  // Rate-stage clock bound of the encoder specification, section 10.6
  // ---------------------------------------------------------------------------

  function automatic longint rate_bound_clocks();
    hd_model_precinct prc;
    hd_model_block    blk;
    longint           bound;
    longint           sweep;
    longint           packet;
    longint           largest;
    longint           scan;
    longint           blocks;
    int               rate;
    int               left;
    int               fixed;
    bit               streamed;
    streamed = tile_passes() > CACHE_PASSES;
    rate = streamed ? 2 : 4;
    blocks = tile.blocks.size();
    bound = 2 * latency + 16 * blocks + (streamed ? 0 : (tile_passes() + 1) / 2);
    for (int l = 0; l < layers; l++) begin
      sweep = 40 + (streamed ? latency : 0);
      largest = 0;
      for (int c = 0; c < ncomp; c++)
      for (int r = 0; r < 6; r++)
      foreach (tile.precincts[c][r][i]) begin
        prc = tile.precincts[c][r][i];
        packet = 8 + 2 * prc.bands;
        for (int b = 0; b < prc.bands; b++)
        foreach (prc.blocks[b][j]) begin
          blk = tile.blocks[prc.blocks[b][j]];
          left = blk.passes - ((l == 0) ? 0 : blk.layer_end[l-1]);
          scan = (left + rate - 1) / rate;
          if (blk.style[STYLE_TERMALL] || blk.style[STYLE_BYPASS]) scan *= 2;
          packet += 6 + scan;
        end
        sweep += packet;
        if (packet > largest) largest = packet;
      end
      if (l <= last_budget) begin
        fixed = 21 + tile.fill1_rounds[l];
        bound += 100 + fixed * sweep + 6 * blocks * (tile.fill1_rounds[l] + 1) +
            tile.fill2_trials[l] * (40 + 3 * largest);
      end else begin
        bound += 100 + sweep;
      end
    end
    return bound;
  endfunction

  function automatic void check_rate_clocks(int t, longint clocks);
    longint bound;
    if (!rate_bound) return;
    bound = rate_bound_clocks();
    $display("tile %0d: rate stage %0d clocks, bound %0d (%0d%%), N %0d, Q %0d, L %0d, %s the pass cache",
             t, clocks, bound, clocks * 100 / bound, tile.blocks.size(), tile_passes(), latency,
             (tile_passes() > CACHE_PASSES) ? "beyond" : "within");
    $display("tile %0d: rate stage reads from clock %0d to %0d of the stage, %0d clocks from the first address to the last beat, %0d bursts, %0d beats",
             t, rate_first_address - rate_job_taken, rate_last_beat - rate_job_taken,
             rate_last_beat - rate_first_address + 1, rate_bursts, rate_beats);
    if (clocks > bound)
      late_fail($sformatf("tile %0d: rate stage takes %0d clocks, bound %0d", t, clocks, bound));
  endfunction

  function automatic int tile_passes();
    int passes;
    passes = 0;
    foreach (tile.blocks[k]) passes += tile.blocks[k].passes;
    return passes;
  endfunction

  // First wrong byte, reported as it arrives so that the packet is named
  // before the checkers see the tile-part sizes
  function automatic void check_arrival();
    int i;
    int packet;
    i = got.size() - 1;
    if (i >= want.size() || got[i] == want[i]) return;
    packet = 0;
    while (packet + 1 < packet_at.size() && packet_at[packet+1] <= i) packet++;
    if (verbose > 2)
      for (int j = packet_at[packet]; j <= i; j++)
        $display("byte %0d: %02x, model %02x", j - packet_at[packet], got[j], want[j]);
    fail($sformatf("packet %0d byte %0d: %02x, model %02x", packet, i - packet_at[packet], got[i],
                   want[i]));
  endfunction

  // Shapes that the directed tiles must have produced
  function automatic void check_directed();
    int h;
    // 148 passes of a block with no zero bit-plane fill the first byte
    if (directed == 1 && max_passes == 148) begin
      if (got[0] != 8'hff) fail("directed header does not start with 0xFF");
      if (got[1][7]) fail("no stuffed bit after 0xFF");
    end

    // one pass of 2047 bytes makes a 24-bit header ending in 0xFF
    if (directed == 2) begin
      if (got[0] != 8'hef || got[1] != 8'hf7 || got[2] != 8'hff || got[3] != 8'h00)
        fail("directed header ending in 0xFF is not followed by 0x00");
    end

    // block 0's codes end on the 24th bit, which completes 0xFF, so block 1
    // starts behind the stuffed bit
    if (directed == 4) begin
      if (got[0] != 8'he1 || got[1] != 8'hbe || got[2] != 8'hff || got[3] != 8'h6a)
        fail($sformatf("header %02x %02x %02x %02x, want e1 be ff 6a", got[0], got[1], got[2],
                       got[3]));
    end

    // Lblock 3 to 8 in layer 0 (200 bytes), to 10 in layer 1 (1000 bytes)
    if (directed == 5) begin
      if (tile.blocks[0].lblock != 10)
        fail($sformatf("Lblock ends at %0d, want 10", tile.blocks[0].lblock));
    end

    // every packet of a tile without code bytes is SOP, 0x00 and EPH
    if (directed == 7) begin
      foreach (tile.packets[i]) begin
        h = packet_at[i];
        if (got[h] != 8'hff || got[h+1] != 8'h91 || got[h+6] != 8'h00 || got[h+7] != 8'hff ||
            got[h+8] != 8'h92 || tile.packets[i].body.size() != 0 ||
            tile.packets[i].header.size() != 9)
          fail($sformatf("empty packet %0d is not SOP, 0x00, EPH", i));
      end
    end

    // the budget pair: layer 0 between 97% of 10,000 and 10,100 less the
    // 18 empty packets of layer 1 (9 bytes each)
    if (directed == 8) begin
      if (tile.packets.size() != 36) fail($sformatf("%0d packets, want 36", tile.packets.size()));
      if (tile.effective_budget[0] != 9_938)
        fail($sformatf("effective budget %0d, want 9938", tile.effective_budget[0]));
      if (tile.bytes_through(0) < 9_700 || tile.bytes_through(0) > 9_938 ||
          tile.bytes_through(1) > 10_100 || tile.bytes_through(1) < 9_797)
        fail($sformatf("layers end at %0d and %0d bytes", tile.bytes_through(0),
                       tile.bytes_through(1)));
    end
  endfunction

  // Each cut trial's total is recomputed from the specification's rule: the
  // kept total less the trial packet's kept bytes plus its bytes at the
  // trial point. Every trial but the last overshoots, and the next count
  // steps down by the larger of one byte and that overshoot.
  function automatic void check_cut_totals(int l);
    hd_model_block   blk;
    longint unsigned kept;
    longint unsigned kept_packet;
    longint unsigned effective;
    longint unsigned exact;
    int              end_byte;
    int              point;
    int              count;
    int              trials;
    blk = tile.blocks[tile.fill2_cut[l]];
    effective = tile.effective_budget[l];
    point = blk.layer_end[l] - 1;
    trials = tile.fill2_cut_totals[l].size();

    // kept point
    blk.layer_end[l] = point;
    blk.layer_bytes[l] = -1;
    kept = tile.tile_total(l);
    kept_packet = packet_bytes(blk, l);
    end_byte = blk.contribution_end(l);
    count = blk.length_at(point + 1) - end_byte;

    // trials
    for (int j = 0; j < trials; j++) begin
      blk.layer_end[l] = point + 1;
      blk.layer_bytes[l] = (j == 0) ? -1 : end_byte + count;
      void'(tile.tile_total(l));
      exact = kept - kept_packet + packet_bytes(blk, l);
      $display("cut trial %0d of layer %0d: count %0d, total %0d, model %0d, budget %0d", j + 1, l,
               count, exact, tile.fill2_cut_totals[l][j], effective);
      if (exact != tile.fill2_cut_totals[l][j])
        fail($sformatf("cut trial %0d: total %0d, model %0d", j + 1, exact,
                       tile.fill2_cut_totals[l][j]));
      if ((j + 1 < trials) != (exact > effective))
        fail($sformatf("cut trial %0d of %0d: total %0d against %0d", j + 1, trials, exact,
                       effective));
      if (exact > effective) begin
        count -= int'((exact - effective > 1) ? exact - effective : 1);
        if (blk.data[end_byte+count-1] == 8'hFF) count--;
      end
    end
    tile.packetize(layers);
  endfunction

  // Header and body bytes of the block's packet in layer l, one precinct a
  // resolution, after the last packetize
  function automatic longint unsigned packet_bytes(hd_model_block blk, int l);
    foreach (tile.packets[i])
    if (tile.packets[i].layer == l && tile.packets[i].comp == blk.comp &&
        tile.packets[i].res == blk.res)
      return tile.packets[i].header.size() + tile.packets[i].body.size();
    fail($sformatf("no layer-%0d packet of block %0d", l, blk.index));
    return 0;
  endfunction

  // Shapes that the fill-step tiles must give in the model
  function automatic void check_fill_shape();
    case (directed)
      9: begin
        if (tile.blocks[47].layer_end[0] != 1 || tile.blocks[47].layer_end[1] != 2)
          fail($sformatf("block 47 ends layers at passes %0d and %0d, want 1 and 2",
                         tile.blocks[47].layer_end[0], tile.blocks[47].layer_end[1]));
        for (int k = 1; k < 47; k++)
        if (tile.blocks[k].layer_end[1] != 1) fail($sformatf("block %0d gains in layer 1", k));
      end
      10, 11: begin
        if (tile.blocks[54].first_layer != layers - 2)
          fail($sformatf("block 54 first included in layer %0d, want %0d",
                         tile.blocks[54].first_layer, layers - 2));
      end
      12: begin
        // a cut kept at its third or fourth trial (design review V5)
        if (cut_scan) begin
          if (verbose) $display("cut trials %0d totals %p effective %0d", tile.fill2_cut_trials[0],
                                tile.fill2_cut_totals[0], tile.effective_budget[0]);
          if (tile.fill2_cut[0] >= 0 && tile.fill2_cut_trials[0] >= 3 &&
              tile.blocks[tile.fill2_cut[0]].layer_bytes[0] >= 0) begin
            cut_shapes++;
            $display("cut kept at trial %0d, totals %p, effective budget %0d",
                     tile.fill2_cut_trials[0], tile.fill2_cut_totals[0],
                     tile.effective_budget[0]);
          end
        end else if (tile.bytes_through(0) < 2_970)
          fail($sformatf("%0d bytes of a 3,000-byte budget", tile.bytes_through(0)));
      end
      16: begin
        if (tile.fill2_cut[1] != 1 || tile.blocks[1].first_layer != 1 ||
            tile.blocks[1].layer_end[1] != 1 || tile.blocks[1].layer_bytes[1] < 0)
          fail($sformatf("block %0d cut in layer 1; block 1 first in layer %0d at pass %0d, byte %0d",
                         tile.fill2_cut[1], tile.blocks[1].first_layer,
                         tile.blocks[1].layer_end[1], tile.blocks[1].layer_bytes[1]));
        if (tile.fill2_cut_trials[1] < 2)
          fail($sformatf("%0d cut trials, want 2 or more", tile.fill2_cut_trials[1]));
        check_cut_totals(1);
      end
      17: begin
        if (tile.fill2_cut_trials[1] < 3)
          fail($sformatf("%0d cut trials, want 3 or more", tile.fill2_cut_trials[1]));
        if (tile.blocks[0].layer_bytes[1] != tile.blocks[0].length_at(1) + CUT_COUNT)
          fail($sformatf("cut ends at byte %0d, want %0d", tile.blocks[0].layer_bytes[1],
                         tile.blocks[0].length_at(1) + CUT_COUNT));
        check_cut_totals(1);
      end
      13: begin
        if (!tile.budget_impossible) fail("no impossible layer");
        foreach (tile.blocks[k])
        if (tile.blocks[k].layer_end[1] != 0)
          fail($sformatf("block %0d gains in an impossible layer", k));
        if (tile.bytes_through(2) > 72)
          fail($sformatf("layer 2 ends at %0d bytes, budget 72", tile.bytes_through(2)));
      end
      default: ;
    endcase
  endfunction

  // Reset in mid-traffic; the memory models and the sink reset with it.
  task automatic apply_reset();
    rst_n           <= 1'b0;
    job_rate.valid  <= 1'b0;
    job_t2.valid    <= 1'b0;
    done_rate.ready <= 1'b0;
    tb_alloc_valid  <= 1'b0;
    tb_fill_valid   <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Tile sequence
  // ---------------------------------------------------------------------------

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("tiles=%d", tiles));
    void'($value$plusargs("stall=%d", stall_pct));
    void'($value$plusargs("latency=%d", latency));
    void'($value$plusargs("exact=%d", exact_latency));
    void'($value$plusargs("bursts=%d", port_bursts));
    void'($value$plusargs("chain=%d", chain));
    void'($value$plusargs("passes=%d", max_passes));
    void'($value$plusargs("directed=%d", directed));
    void'($value$plusargs("comps=%d", comps));
    void'($value$plusargs("verbose=%d", verbose));
    void'($value$plusargs("reset_tile=%d", reset_tile));
    void'($value$plusargs("reset_delay=%d", reset_delay));
    void'($value$plusargs("budgets=%d", budgets));
    void'($value$plusargs("budget_kind=%d", budget_kind));
    void'($value$plusargs("fill=%d", fill));
    void'($value$plusargs("fill_check=%d", fill_check));
    void'($value$plusargs("prog=%d", force_prog));
    void'($value$plusargs("sop=%d", force_sop));
    void'($value$plusargs("eph=%d", force_eph));
    void'($value$plusargs("tp=%d", force_tp));
    void'($value$plusargs("style=%d", force_style));
    void'($value$plusargs("every=%d", force_every));
    void'($value$plusargs("levels=%d", force_levels));
    void'($value$plusargs("bound_check=%d", bound_check));
    void'($value$plusargs("layers=%d", force_layers));
    void'($value$plusargs("style_mask=%d", style_mask));
    void'($value$plusargs("blocks_max=%d", blocks_max));
    void'($value$plusargs("limit=%d", limit));
    void'($value$plusargs("model_only=%d", model_only));
    void'($value$plusargs("ones=%d", ones));
    void'($value$plusargs("ff_headers=%d", ff_headers));
    void'($value$plusargs("records_check=%d", records_check));
    void'($value$plusargs("rate_bound=%d", rate_bound));
    void'($value$plusargs("cut_scan=%d", cut_scan));
    void'($value$plusargs("grid=%d", grid));
    void'($value$plusargs("small_tiles=%d", small_tiles));
    void'($value$plusargs("within_cache=%d", within_cache));
    void'($value$plusargs("table_passes=%d", table_passes));
    rng_state = (longint'(seed) + 1) * 64'h9E37_79B9_7F4A_7C15;
    stall_state = (longint'(seed) + 1) * 64'hD6E8_FEB8_6659_FD93;
    if (directed >= 8 && directed != 14 && directed < 21) budgets = 1;
    hd_model_tables::build();
    model_mem = new();
    model_coder = new();

    job_rate.valid = 1'b0;
    job_t2.valid = 1'b0;
    done_rate.ready = 1'b0;
    tb_alloc_valid = 1'b0;
    tb_fill_valid = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int t = 0; t < tiles; t++) begin
      make_tile(t);
      if (model_only) begin
        show_tile(t);
        @(posedge clk);
        continue;
      end
      if (t == reset_tile) begin
        fork
          run_tile(t);
          repeat (reset_delay) @(posedge clk);
        join_any
        disable fork;
        $display("reset in tile %0d after %0d clocks, %0d bytes out", t, reset_delay, got.size());
        apply_reset();
      end
      run_tile(t);
    end

    $display("headers ending in 0xFF 0x00: %0d, blocks first included after layer 0: %0d",
             stuffed_endings, late_blocks);
    if (budgets) $display("headers of budgeted layers holding 0xFF: %0d", ff_budget_headers);
    if (records_check) $display("fill records of the rate stage matched: %0d", rate_records_seen);
    if (ff_headers && ff_budget_headers == 0) fail("no header of a budgeted layer holds 0xFF");
    $display("contributions ending inside a pass: %0d, of them in a pass that ends a segment: %0d",
             cut_passes, cut_segment_ends);
    $display("contributions ending in the rest of a pass cut by an earlier layer: %0d",
             cuts_in_rest);
    if (!chain) $display("fill records sent by the testbench: %0d", fill_record_count);
    if (cut_scan) begin
      $display("cuts kept at a third or fourth trial: %0d", cut_shapes);
      if (cut_shapes == 0) fail("no cut kept at a third or fourth trial");
    end
    $display("packet stage clocks over all tiles: %0d", packet_clocks);
    if (budgets) begin
      $display("budgeted tiles: %0d, with an impossible budget: %0d", budget_tiles,
               impossible_tiles);
      $display("impossible layers: %0d", impossible_layers);
      $display("budgeted layers above the lossless size: %0d, below 97%% in no case of the table: %0d",
               fill_layers, fill_short);
      foreach (fill_excused[c])
        $display("below 97%%, excused as %s: %0d", fill_case_text(c), fill_excused[c]);
      $display("fill step 1 moves: %0d in %0d kept rounds, rounds undone by the exact check: %0d",
               step1_moves, step1_rounds, step1_fallbacks);
      $display("fill step 1 moves whose own growth exceeds their own bound: %0d", bound_increments);
      $display("fill step 2 cut blocks: %0d, trials: %0d", step2_cuts, step2_trials);
      if (fill_check && fill_short > 0)
        fail($sformatf("%0d of %0d layers below 97%% of their budget", fill_short, fill_layers));
    end
    if (bound_misses > 0) fail($sformatf("%0d clock bounds missed", bound_misses));
    $display("TEST PASSED");
    $finish;
  end

endmodule
