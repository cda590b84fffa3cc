// =============================================================================
// tb_cbsched.sv
// Block scheduler unit test with stub lanes
// =============================================================================

module tb_cbsched #(
    parameter int unsigned CODERS = 6
);

  import hd_pkg::*;
  import hd_dist_tables_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and plusargs
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;

  always #5 clk = ~clk;

  int unsigned seed = 1;
  int          tiles = 4;
  int          max_side = 40;
  int          code_min = 10;
  int          code_max = 300;
  int          report_gap = 40;
  int          read_latency = 100;
  int          expect_overlap = 0;
  int          big_blocks = 0;
  int          narrow = 0;
  int          grid_top = 0;
  int          far = 0;
  longint      cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  hd_job_if job ();
  hd_rowrdy_if rowrdy ();
  hd_axi_rd_if axi ();
  hd_lane_if lanes[CODERS] ();
  hd_done_if done ();

  hd_cbsched #(
      .NUM_CODERS (CODERS),
      .CB_MAX_LOG2(6)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .flush (flush),
      .job   (job),
      .rowrdy(rowrdy),
      .axi   (axi),
      .lanes (lanes),
      .done  (done)
  );

  task automatic fail(input string why);
    $display("TEST FAILED: %s (cycle %0d)", why, cycle);
    $fatal(1, why);
  endtask

  // ---------------------------------------------------------------------------
  // Specification model of a tile
  // ---------------------------------------------------------------------------

  typedef struct {
    int comp;
    int res;
    int band;
    int nb;
    longint x0;
    longint y0;
    longint x1;
    longint y1;
    int xcb;
    int ycb;
    int across;
    int down;
    int first;
    int mb;
  } band_t;

  typedef struct {
    hd_job_t         job;
    hd_token_t       tok;
    hd_slot_layout_t layout;
    band_t           bands[$];
    int              blocks;
    hd_blk_t         blk[int];
    int              block_band[int];
    int              block_row[int];
    bit              started[int];
    bit              completed[int];
    bit              area;
  } tile_t;

  function automatic longint ceil_pow2(longint value, int shift);
    return (value + (longint'(1) << shift) - 1) >>> shift;
  endfunction

  function automatic longint floor_pow2(longint value, int shift);
    return value >>> shift;
  endfunction

  function automatic longint min_int(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  function automatic longint max_int(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  // blocks whose grid cell ends at 2^32, in x and in y
  int top_cells_x = 0;
  int top_cells_y = 0;

  function automatic void build_tile(ref tile_t tile);
    int first = 0;
    tile.bands.delete();
    for (int c = 0; c < tile.job.ncomp; c++) begin
      hd_comp_cfg_t cfg = tile.job.comp[c];
      for (int r = 0; r <= cfg.levels; r++) begin
        for (int b = (r == 0 ? 0 : 1); b <= (r == 0 ? 0 : 3); b++) begin
          band_t bd;
          int    nb = (r == 0) ? cfg.levels : cfg.levels - r + 1;
          int    xo = (b == 1 || b == 3) ? (1 << nb) / 2 : 0;
          int    yo = (b == 2 || b == 3) ? (1 << nb) / 2 : 0;
          int    ppx = cfg.precincts[r][3:0];
          int    ppy = cfg.precincts[r][7:4];
          int    gain = (b == 0) ? 0 : (b == 3) ? 2 : 1;
          int    rct = (tile.job.mct && (c == 1 || c == 2)) ? 1 : 0;
          bd.comp   = c;
          bd.res    = r;
          bd.band   = b;
          bd.nb     = nb;
          bd.x0     = ceil_pow2(longint'(tile.job.tx0) - xo, nb);
          bd.x1     = ceil_pow2(longint'(tile.job.tx1) - xo, nb);
          bd.y0     = ceil_pow2(longint'(tile.job.ty0) - yo, nb);
          bd.y1     = ceil_pow2(longint'(tile.job.ty1) - yo, nb);
          bd.xcb    = int'(min_int(cfg.xcb, (r == 0) ? ppx : ppx - 1));
          bd.ycb    = int'(min_int(cfg.ycb, (r == 0) ? ppy : ppy - 1));
          bd.across = int'(ceil_pow2(bd.x1, bd.xcb) - floor_pow2(bd.x0, bd.xcb));
          bd.down   = int'(ceil_pow2(bd.y1, bd.ycb) - floor_pow2(bd.y0, bd.ycb));
          if (bd.x1 <= bd.x0 || bd.y1 <= bd.y0) begin
            bd.across = 0;
            bd.down   = 0;
          end
          bd.first = first;
          bd.mb    = cfg.guard + cfg.precision + rct + gain - 1;
          for (int br = 0; br < bd.down; br++) begin
            for (int bc = 0; bc < bd.across; bc++) begin
              hd_blk_t blk = '0;
              int      k = first + br * bd.across + bc;
              longint  cell_right = (floor_pow2(bd.x0, bd.xcb) + bc + 1) << bd.xcb;
              longint  cell_bottom = (floor_pow2(bd.y0, bd.ycb) + br + 1) << bd.ycb;
              longint  left = max_int(bd.x0, (floor_pow2(bd.x0, bd.xcb) + bc) << bd.xcb);
              longint  right = min_int(bd.x1, cell_right);
              longint  top = max_int(bd.y0, (floor_pow2(bd.y0, bd.ycb) + br) << bd.ycb);
              longint  bottom = min_int(bd.y1, cell_bottom);
              if (cell_right == longint'(1) << 32) top_cells_x++;
              if (cell_bottom == longint'(1) << 32) top_cells_y++;
              blk.slot           = tile.tok.slot;
              blk.seq            = tile.tok.seq;
              blk.index          = BLOCK_W'(k);
              blk.comp           = COMP_W'(c);
              blk.res            = RES_W'(r);
              blk.band           = hd_band_e'(b);
              blk.width          = 7'(right - left);
              blk.height         = 7'(bottom - top);
              blk.xcb            = 3'(max_int(bd.xcb, 2));
              blk.mb             = PLANE_W'(bd.mb);
              blk.roi_shift      = cfg.roi_shift[4:0];
              blk.style          = cfg.style;
              blk.irreversible   = 1'b0;
              blk.log_weight     = WL[nb][b];
              blk.coef_addr      = tile.layout.base + k * tile.layout.coef_stride;
              blk.code_addr      = tile.layout.code_base + k * tile.layout.code_stride;
              blk.code_area      = tile.layout.code_stride;
              blk.table_addr     = tile.layout.table_base + k * tile.layout.table_stride;
              tile.blk[k]        = blk;
              tile.block_band[k] = tile.bands.size();
              tile.block_row[k]  = br;
            end
          end
          first += bd.across * bd.down;
          tile.bands.push_back(bd);
        end
      end
    end
    tile.blocks = first;
  endfunction

  // coefficient memory holds a hash of the word address
  function automatic logic [31:0] mem_word(logic [31:0] addr);
    logic [31:0] value = addr * 32'h9E37_79B1;
    return value ^ (value >> 15);
  endfunction

  // ---------------------------------------------------------------------------
  // Random tiles
  // ---------------------------------------------------------------------------

  tile_t tile_list[$];

  function automatic tile_t make_tile(int index);
    tile_t t;
    int    side_min = big_blocks ? 64 : 1;
    int    side_x = $urandom_range(side_min, max_side);
    int    side_y = $urandom_range(side_min, max_side);
    int    xcb_max = 0;
    int    ycb_max = 0;
    t.job       = '0;
    t.job.ncomp = 3'($urandom_range(1, COMPS_MAX));
    t.job.mct   = (t.job.ncomp >= 3) && ($urandom_range(0, 1) == 1);
    t.job.tx0   = $urandom_range(0, 300);
    t.job.ty0   = $urandom_range(0, 300);
    t.job.tx1   = t.job.tx0 + side_x;
    t.job.ty1   = t.job.ty0 + side_y;
    // Tiles ending in the last cells of the grid, or anywhere on it
    if (grid_top[0]) begin
      t.job.tx1 = 32'hFFFF_FFFF - 32'($urandom_range(0, 8));
      t.job.tx0 = t.job.tx1 - 32'(side_x);
    end
    if (grid_top[1]) begin
      t.job.ty1 = 32'hFFFF_FFFF - 32'($urandom_range(0, 8));
      t.job.ty0 = t.job.ty1 - 32'(side_y);
    end
    if (far != 0) begin
      t.job.tx0 = $urandom_range(0, 32'hFFFF_FFFF - 32'(side_x));
      t.job.ty0 = $urandom_range(0, 32'hFFFF_FFFF - 32'(side_y));
      if ($urandom_range(0, 3) == 0) t.job.tx0 = 32'hFFFF_FFFF - 32'($urandom_range(side_x, 200));
      if ($urandom_range(0, 3) == 0) t.job.ty0 = 32'hFFFF_FFFF - 32'($urandom_range(side_y, 200));
      t.job.tx1 = t.job.tx0 + 32'(side_x);
      t.job.ty1 = t.job.ty0 + 32'(side_y);
    end
    if (narrow != 0) begin
      t.job.ncomp = 3'(COMPS_MAX);
      t.job.mct   = 1'b0;
      t.job.tx0   = 4 * $urandom_range(0, 75);
      t.job.tx1   = t.job.tx0 + 7;
      t.job.ty0   = 64 * $urandom_range(0, 4);
      t.job.ty1   = t.job.ty0 + 32'(index % 64) + 1;
    end
    for (int c = 0; c < t.job.ncomp; c++) begin
      hd_comp_cfg_t cfg = '0;
      cfg.precision = 5'($urandom_range(2, 12));
      cfg.levels    = 3'($urandom_range(0, 3));
      cfg.xcb       = 4'($urandom_range(2, 6));
      cfg.ycb       = 4'($urandom_range(2, 6));
      if (cfg.xcb + cfg.ycb > 12) cfg.ycb = 4'(12 - cfg.xcb);
      cfg.guard     = 3'($urandom_range(1, 3));
      cfg.style     = 6'($urandom_range(0, 63));
      cfg.roi_shift = 8'($urandom_range(0, 31));
      for (int r = 0; r < 6; r++) begin
        int ppx = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 4) : 15;
        int ppy = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 4) : 15;
        cfg.precincts[r] = {4'(ppy), 4'(ppx)};
      end

      // Only a component without levels has a band reaching the grid top.
      if ((grid_top != 0 || far != 0) && (c == 0 || $urandom_range(0, 1) == 0)) cfg.levels = '0;

      // largest blocks, each whole 64 x 64 block read in one run
      if (big_blocks != 0) begin
        cfg.levels    = '0;
        cfg.xcb       = 4'd6;
        cfg.ycb       = 4'd6;
        cfg.precincts = '1;
      end

      // Component c has xcb' = c, so the blocks are 1, 2 and 1, 4 and 3, and
      // up to 7 coefficients wide, and 1 to 64 rows high.
      if (narrow != 0) begin
        cfg.levels       = '0;
        cfg.xcb          = 4'd6;
        cfg.ycb          = 4'd6;
        cfg.precincts    = '1;
        cfg.precincts[0] = {4'd15, 4'(c)};
      end

      t.job.comp[c] = cfg;
      xcb_max = max_int(xcb_max, cfg.xcb);
      ycb_max = max_int(ycb_max, cfg.ycb);
    end
    if (t.job.mct) begin
      t.job.comp[1].precision = t.job.comp[0].precision;
      t.job.comp[2].precision = t.job.comp[0].precision;
    end
    t.tok.desc = 3'(index % 8);
    t.tok.slot = 2'(index % 3);
    t.tok.seq = 4'(index);
    t.layout = '0;
    t.layout.coef_stride = 24'(4 << (xcb_max + ycb_max));
    t.layout.base = 32'h1000_0000 + 32'(index) * 32'h0100_0000 + 32'h1000 -
        32'(16 * $urandom_range(0, 64));
    t.layout.code_stride = 24'(16 * $urandom_range(4, 300));
    t.layout.table_stride = 24'(16 * $urandom_range(2, 80));
    t.layout.code_base = 32'h8000_0000 + 32'(index) * 32'h0100_0000;
    t.layout.table_base = 32'hC000_0000 + 32'(index) * 32'h0100_0000;
    build_tile(t);
    return t;
  endfunction

  // ---------------------------------------------------------------------------
  // Jobs, at most three tiles in flight
  // ---------------------------------------------------------------------------

  int jobs_given = 0;
  int tiles_done = 0;

  task automatic drive_jobs();
    @(negedge clk);
    for (int i = 0; i < tiles; i++) begin
      while (i - tiles_done >= 3) @(negedge clk);
      repeat ($urandom_range(0, 20)) @(negedge clk);
      job.valid  = 1'b1;
      job.job    = tile_list[i].job;
      job.tok    = tile_list[i].tok;
      job.layout = tile_list[i].layout;
      jobs_given = i + 1;
      #1;
      while (!job.ready) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      job.valid = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Readiness reports, each band in row order, bands interleaved at random
  // ---------------------------------------------------------------------------

  int reported[int][int];

  task automatic quiet_inputs();
    job.valid        = 1'b0;
    job.job          = '0;
    job.tok          = '0;
    job.layout       = '0;
    rowrdy.valid     = 1'b0;
    rowrdy.slot      = '0;
    rowrdy.seq       = '0;
    rowrdy.comp      = '0;
    rowrdy.res       = '0;
    rowrdy.band      = BAND_LL;
    rowrdy.block_row = '0;
    rowrdy.tile_end  = 1'b0;
    done.ready       = 1'b0;
  endtask

  task automatic drive_reports();
    @(negedge clk);
    for (int i = 0; i < tiles; i++) begin
      automatic int live[$];
      automatic int next[int];
      automatic int left = 0;
      while (jobs_given <= i) @(negedge clk);
      foreach (tile_list[i].bands[b]) begin
        if (tile_list[i].bands[b].down > 0) begin
          live.push_back(b);
          next[b] = 0;
          left += tile_list[i].bands[b].down;
        end
      end
      while (live.size() > 0) begin
        automatic int    pick = $urandom_range(0, live.size() - 1);
        automatic int    b = live[pick];
        automatic band_t bd = tile_list[i].bands[b];
        repeat ($urandom_range(0, report_gap)) @(negedge clk);
        reported[i][b]   = next[b] + 1;
        rowrdy.valid     = 1'b1;
        rowrdy.slot      = tile_list[i].tok.slot;
        rowrdy.seq       = tile_list[i].tok.seq;
        rowrdy.comp      = COMP_W'(bd.comp);
        rowrdy.res       = RES_W'(bd.res);
        rowrdy.band      = hd_band_e'(bd.band);
        rowrdy.block_row = 8'(next[b]);
        left--;
        rowrdy.tile_end = (left == 0);
        @(negedge clk);
        rowrdy.valid = 1'b0;
        next[b]++;
        if (next[b] == bd.down) live.delete(pick);
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && !flush && rowrdy.valid && !rowrdy.ready) fail("readiness report refused");
  end

  // ---------------------------------------------------------------------------
  // AXI read slave with a fixed latency
  // ---------------------------------------------------------------------------

  typedef struct {
    longint      due;
    logic [31:0] addr;
    int          beats;
    bit          stale;
  } rd_t;

  // With flush_offered the slave takes no address around a flush, so the
  // flush ends with a block address still offered. That burst is answered
  // later with a marker word that must never reach a lane.
  localparam logic [31:0] STALE_WORD = 32'hBAD0_F1A5;

  int flush_offered = 0;
  bit ar_held = 1'b0;
  bit stale_offer = 1'b0;
  int stale_taken = 0;

  rd_t rd_queue[$];
  logic ar_waiting;

  always @(posedge clk) ar_waiting <= axi.arvalid && !axi.arready;

  int rd_beat = 0;
  int rd_outstanding = 0;

  function automatic int tile_of_addr(logic [31:0] addr);
    for (int i = 0; i < tiles; i++) begin
      if (addr >= tile_list[i].layout.base
          && addr < tile_list[i].layout.base + tile_list[i].blocks * tile_list[i].layout.coef_stride)
        return i;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      axi.arready <= 1'b0;
      axi.rvalid  <= 1'b0;
      rd_queue.delete();
      rd_beat        = 0;
      rd_outstanding = 0;
    end else begin
      if (axi.arvalid && axi.arready) begin
        rd_t rd;
        int  i;
        int  k;
        rd.addr  = axi.araddr;
        rd.beats = axi.arlen + 1;
        rd.stale = stale_offer;
        rd.due   = cycle + read_latency + $urandom_range(0, 20);
        if (rd_queue.size() > 0 && rd.due < rd_queue[$].due) rd.due = rd_queue[$].due;
        if (rd.addr[3:0] != 0) fail("unaligned ARADDR");
        if (axi.arlen > 15) fail("ARLEN above 15");
        if ((rd.addr >> 12) != ((rd.addr + rd.beats * 16 - 1) >> 12)) fail("read crosses 4 KB");
        i = tile_of_addr(rd.addr);
        if (flush && !ar_waiting) fail("read started during a flush");
        if (stale_offer) begin
          stale_offer = 1'b0;
          stale_taken++;
        end else begin
          if (i < 0) fail("read outside every coefficient area");
          k = (rd.addr - tile_list[i].layout.base) / tile_list[i].layout.coef_stride;
          if (tile_of_addr(
                  rd.addr + rd.beats * 16 - 1
              ) != i || (rd.addr + rd.beats * 16 - 1 - tile_list[i].layout.base) /
                  tile_list[i].layout.coef_stride != k)
            fail("read spans two blocks");
          if (!reported[i].exists(
                  tile_list[i].block_band[k]
              ) || reported[i][tile_list[i].block_band[k]] <= tile_list[i].block_row[k])
            fail("block read before its row was reported");
        end
        rd_queue.push_back(rd);
        rd_outstanding++;
        if (rd_outstanding > 8) fail("more than 8 reads outstanding");
      end
      if (axi.rvalid && !axi.rready) fail("RREADY low with read data");
      if (axi.rvalid && axi.rready) begin
        rd_beat++;
        if (rd_beat == rd_queue[0].beats) begin
          void'(rd_queue.pop_front());
          rd_beat = 0;
          rd_outstanding--;
        end
      end
      axi.arready <= !ar_held && ($urandom_range(0, 3) != 0);
      if (rd_queue.size() > 0 && rd_queue[0].due <= cycle) begin
        automatic logic [31:0] addr = rd_queue[0].addr + 16 * rd_beat;
        axi.rvalid <= 1'b1;
        for (int w = 0; w < 4; w++)
        axi.rdata[32*w+:32] <= rd_queue[0].stale ? STALE_WORD : mem_word(addr + 4 * w);
        axi.rlast <= (rd_beat == rd_queue[0].beats - 1);
        axi.rresp <= AXI_RESP_OKAY;
      end else begin
        axi.rvalid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stub lanes
  // ---------------------------------------------------------------------------

  int                    overlap = 0;
  int                    blocks_started = 0;
  bit                    restart = 1'b0;
  logic [AXI_DATA_W-1:0] lane_buffer         [CODERS][1024];
  logic [    CODERS-1:0] lane_active;
  int                    rob_full_cycles = 0;

  always @(posedge clk) begin
    if (dut.rob_count == 6'd32) rob_full_cycles++;
  end

  // block rows taken while the band walk of their own tile still runs
  int walk_rows = 0;
  int expect_walk_rows = 0;

  always @(posedge clk) begin
    if (rst_n && !flush && dut.take_row && dut.setup_active && dut.setup_slot == dut.dispatch_slot)
      walk_rows++;
  end

  // With early_release a stub lane frees its buffer (idle) when its passes
  // end and completes the block later. With pipelined it also takes the next
  // block then, and completes its blocks in start order.
  int early_release = 0;
  int pipelined = 0;
  int early_fills = 0;
  int two_started = 0;

  for (genvar l = 0; l < CODERS; l++) begin : g_lane
    hd_blk_t current;
    hd_blk_t finishing;
    hd_blk_t finish_queue[$];
    int      in_flight;

    // passes: start, hold the buffer, release it
    initial begin
      lanes[l].idle        = 1'b0;
      lanes[l].start_ready = 1'b0;
      lanes[l].busy        = 1'b0;
      lanes[l].mq_active   = 1'b0;
      in_flight            = 0;
      forever begin
        lanes[l].idle        = 1'b0;
        lanes[l].start_ready = 1'b0;
        while (restart || !rst_n) begin
          finish_queue.delete();
          in_flight = 0;
          @(negedge clk);
        end
        while (!early_release && in_flight != 0 && !restart) @(negedge clk);
        if (restart) continue;
        lanes[l].idle = 1'b1;
        forever begin
          lanes[l].start_ready = (pipelined || in_flight == 0) && ($urandom_range(0, 3) != 0);
          #1;
          if (restart || (lanes[l].start_valid && lanes[l].start_ready)) break;
          @(negedge clk);
        end
        if (restart) continue;
        current = lanes[l].blk;
        in_flight++;
        if (in_flight > 1) two_started++;
        @(negedge clk);
        lanes[l].idle        = 1'b0;
        lanes[l].start_ready = 1'b0;
        lanes[l].busy        = 1'b1;
        check_start(l, current);
        for (int n = $urandom_range(code_min, code_max); n > 0 && !restart; n--) @(negedge clk);
        if (restart) continue;
        finish_queue.push_back(current);
      end
    end

    // completions in start order
    initial begin
      lanes[l].done_valid = 1'b0;
      lanes[l].done       = '0;
      forever begin
        lanes[l].done_valid = 1'b0;
        while (restart || !rst_n || finish_queue.size() == 0) @(negedge clk);
        finishing = finish_queue.pop_front();
        if (early_release) begin
          for (int n = $urandom_range(0, code_max); n > 0 && !restart; n--) @(negedge clk);
        end
        if (restart) continue;
        lanes[l].done_valid         = 1'b1;
        lanes[l].done.slot          = finishing.slot;
        lanes[l].done.seq           = finishing.seq;
        lanes[l].done.index         = finishing.index;
        lanes[l].done.passes        = 8'($urandom_range(0, 100));
        lanes[l].done.length        = 24'($urandom_range(0, 5000));
        lanes[l].done.area_overflow = ($urandom_range(0, 40) == 0);
        #1;
        while (!lanes[l].done_ready && !restart) begin
          @(negedge clk);
          #1;
        end
        if (restart) continue;
        @(negedge clk);
        note_done(finishing, lanes[l].done.area_overflow);
        lanes[l].done_valid = 1'b0;
        if (in_flight > 0) in_flight--;
        if (in_flight == 0) lanes[l].busy = 1'b0;
      end
    end

    assign lane_active[l] = lanes[l].fill_valid || lanes[l].start_valid
                          || (!rst_n && lanes[l].done_ready);

    always @(posedge clk) begin
      if (rst_n && !flush && lanes[l].fill_valid) begin
        if (!lanes[l].idle) fail("fill while the lane is busy");
        if (lanes[l].fill_data[31:0] == STALE_WORD)
          fail("data of a burst offered across a flush reached a lane");
        if (in_flight != 0) early_fills++;
        lane_buffer[l][lanes[l].fill_addr] <= lanes[l].fill_data;
      end
    end
  end

  function automatic logic [31:0] lane_word(int l, int word);
    logic [AXI_DATA_W-1:0] beat = lane_buffer[l][word/4];
    return beat[32*(word%4)+:32];
  endfunction

  // Tokens repeat every 48 tiles, so a block belongs to the oldest open tile
  // with its token.
  function automatic int tile_of_token(logic [SLOT_W-1:0] slot, logic [3:0] seq);
    for (int n = tiles_done; n < tiles; n++) begin
      if (tile_list[n].tok.slot == slot && tile_list[n].tok.seq == seq) return n;
    end
    return -1;
  endfunction

  // block shapes started, width by height
  bit shape_seen[int][int];

  task automatic check_start(int l, hd_blk_t blk);
    int i = tile_of_token(blk.slot, blk.seq);
    int k = blk.index;
    if (i < 0) fail("start of an unknown or finished tile");
    if (!tile_list[i].blk.exists(k)) fail("start of an unknown block");
    if (tile_list[i].started.exists(k))
      fail($sformatf("block %0d of tile %0d started twice", k, i));
    tile_list[i].started[k] = 1'b1;
    shape_seen[blk.width][blk.height] = 1'b1;
    blocks_started++;
    if (i > tiles_done) overlap++;
    if (blk != tile_list[i].blk[k]) begin
      $display("got  %p", blk);
      $display("want %p", tile_list[i].blk[k]);
      $display("block %0d of tile %0d: got %0d x %0d, want %0d x %0d", k, i, blk.width, blk.height,
               tile_list[i].blk[k].width, tile_list[i].blk[k].height);
      fail("block descriptor mismatch");
    end
    // rows at 2^xcb' words in memory and 2^xcb words in the lane buffer
    for (int r = 0; r < blk.height; r++) begin
      for (int c = 0; c < blk.width; c++) begin
        int word = (r << blk.xcb) + c;
        int source = (r << tile_list[i].bands[tile_list[i].block_band[k]].xcb) + c;
        if (lane_word(l, word) != mem_word(blk.coef_addr + 4 * source)) begin
          $display("lane %0d block %0d %0dx%0d row %0d column %0d", l, k, blk.width, blk.height,
                   r, c);
          fail("block buffer data mismatch");
        end
      end
    end
  endtask

  task automatic note_done(hd_blk_t blk, bit area);
    int n = tile_of_token(blk.slot, blk.seq);
    if (n < 0) fail("completion of an unknown or finished tile");
    if (tile_list[n].completed.exists(blk.index)) fail("block completed twice");
    tile_list[n].completed[blk.index] = 1'b1;
    if (area) tile_list[n].area = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Tile completion in order
  // ---------------------------------------------------------------------------

  task automatic drive_done();
    @(negedge clk);
    forever begin
      done.ready = ($urandom_range(0, 2) != 0);
      #1;
      if (done.valid && done.ready) begin
        automatic tile_t t = tile_list[tiles_done];
        if (done.tok != t.tok) fail("tile completed out of order");
        if (t.completed.size() != t.blocks) begin
          $display("completed %0d of %0d", t.completed.size(), t.blocks);
          fail("tile completed before its blocks");
        end
        if (done.result.code != RES_OK) fail("tile result");
        if (done.result.flags[FLAG_AREA_OVERFLOW] != t.area) fail("area overflow flag");
        @(negedge clk);
        tiles_done++;
      end else begin
        @(negedge clk);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  int reset_at = 0;
  int flush_at = 0;

  // no port may take or offer a transfer
  task automatic check_quiet(string why);
    if (job.ready) fail({"job taken during ", why});
    if (done.valid) fail({"completion offered during ", why});
    for (int l = 0; l < CODERS; l++) begin
      if (lane_active[l]) fail({"lane port active during ", why});
    end
    if (!rst_n && (axi.arvalid || axi.rready || rowrdy.ready)) fail("port active in reset");
  endtask


  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("tiles=%d", tiles));
    void'($value$plusargs("side=%d", max_side));
    void'($value$plusargs("code_min=%d", code_min));
    void'($value$plusargs("code_max=%d", code_max));
    void'($value$plusargs("gap=%d", report_gap));
    void'($value$plusargs("latency=%d", read_latency));
    void'($value$plusargs("overlap=%d", expect_overlap));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("flush_at=%d", flush_at));
    void'($value$plusargs("flush_offered=%d", flush_offered));
    void'($value$plusargs("big_blocks=%d", big_blocks));
    void'($value$plusargs("narrow=%d", narrow));
    void'($value$plusargs("top=%d", grid_top));
    void'($value$plusargs("far=%d", far));
    void'($value$plusargs("early_release=%d", early_release));
    void'($value$plusargs("pipelined=%d", pipelined));
    void'($value$plusargs("walk_rows=%d", expect_walk_rows));
    void'($urandom(seed));
    quiet_inputs();
    for (int i = 0; i < tiles; i++) tile_list.push_back(make_tile(i));
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    fork
      drive_jobs();
      drive_reports();
      drive_done();
    join_none
    if (reset_at > 0 || flush_at > 0) begin
      repeat ((reset_at > 0) ? reset_at : flush_at) @(posedge clk);
      if (flush_offered) begin
        ar_held = 1'b1;
        do @(negedge clk); while (!(axi.arvalid && ar_waiting));
      end
      disable fork;
      @(negedge clk);
      quiet_inputs();
      restart = 1'b1;
      if (reset_at > 0) begin
        rst_n = 1'b0;
        repeat (4) begin
          @(negedge clk);
          check_quiet("reset");
        end
      end else begin
        flush = 1'b1;
        // hold the flush until every read has its data
        do begin
          @(negedge clk);
          check_quiet("flush");
        end while (rd_queue.size() != 0 || (axi.arvalid && !flush_offered));
        repeat (3) @(negedge clk);
        if (flush_offered) begin
          if (!axi.arvalid) fail("no block address offered when the flush ended");
          stale_offer = 1'b1;
        end
      end
      $display("restart after %s at cycle %0d with %0d tiles done",
               (reset_at > 0) ? "reset" : "flush", cycle, tiles_done);
      tile_list.delete();
      reported.delete();
      jobs_given = 0;
      tiles_done = 0;
      for (int i = 0; i < tiles; i++) tile_list.push_back(make_tile(i));
      rst_n   = 1'b1;
      flush   = 1'b0;
      restart = 1'b0;
      if (flush_offered) begin
        repeat (20) @(negedge clk);
        ar_held = 1'b0;
      end
      fork
        drive_jobs();
        drive_reports();
        drive_done();
      join_none
    end
    fork
      begin
        wait (tiles_done == tiles);
        repeat (20) @(posedge clk);
      end
      begin
        repeat (3000000) @(posedge clk);
        $display("tiles done %0d, blocks started %0d", tiles_done, blocks_started);
        fail("watchdog");
      end
    join_any
    if (expect_overlap && overlap == 0) fail("no block of a later tile started early");
    if (early_release && early_fills == 0)
      fail("no block was fetched while its lane finished another");
    if (pipelined && two_started == 0) fail("no lane held two started blocks");
    if (narrow) begin
      for (int w = 1; w <= 4; w++) begin
        for (int h = 1; h <= 64; h++) begin
          if (!shape_seen.exists(w) || !shape_seen[w].exists(h))
            fail($sformatf("no %0d x %0d block started", w, h));
        end
      end
    end
    if (expect_walk_rows && walk_rows == 0) fail("no block row was taken during its band walk");
    $display("blocks whose cell ends at 2^32: %0d in x, %0d in y", top_cells_x, top_cells_y);
    if (grid_top[0] && top_cells_x == 0) fail("no block cell ended at 2^32 in x");
    if (grid_top[1] && top_cells_y == 0) fail("no block cell ended at 2^32 in y");
    if (flush_offered && stale_taken != 1)
      fail("the address offered across the flush was not sent");
    $display("tiles %0d, blocks %0d, early starts %0d, reorder buffer full %0d, cycles %0d", tiles,
             blocks_started, overlap, rob_full_cycles, cycle);
    $display("beats filled during coding %0d, starts with two blocks in a lane %0d", early_fills,
             two_started);
    $display("block rows taken during their band walk %0d", walk_rows);
    begin
      int four_comp_tiles = 0;
      foreach (tile_list[i]) if (tile_list[i].job.ncomp == 3'(COMPS_MAX)) four_comp_tiles++;
      $display("tiles of four components %0d", four_comp_tiles);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
