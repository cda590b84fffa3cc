// =============================================================================
// tb_quant.sv
// Quantizer unit test against a specification model
// =============================================================================

module tb_quant;

  import hd_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and plusargs
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;

  always #5 clk = ~clk;

  int unsigned seed = 1;
  int          tiles = 3;
  int          max_side = 48;
  int          stall_pct = 30;
  int          overflow_test = 0;
  int          irreversible_test = 0;
  int          roi_test = 0;
  int          max_open = 0;
  int          levels_max = 3;
  int          fixed_cb = 0;
  int          min_rate = 0;
  int          min_side = 1;
  int          bresp_latency_max = 60;
  int          grid_top = 0;
  int          far = 0;
  longint      cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  hd_job_if job ();
  hd_coef_if coef ();
  hd_axi_wr_if axi ();
  hd_rowrdy_if rowrdy ();
  hd_done_if done ();

  hd_quant dut (
      .clk   (clk),
      .rst_n (rst_n),
      .flush (flush),
      .job   (job),
      .coef  (coef),
      .axi   (axi),
      .rowrdy(rowrdy),
      .done  (done)
  );

  task automatic fail(input string why);
    $display("TEST FAILED: %s (cycle %0d)", why, cycle);
    $fatal(1, why);
  endtask

  // ---------------------------------------------------------------------------
  // Specification model of one tile
  // ---------------------------------------------------------------------------

  typedef struct {
    int comp;
    int res;
    int band;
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
    int nb;
    longint recip;
    int shift;
    longint roi_x0[4];
    longint roi_x1[4];
    longint roi_y0[4];
    longint roi_y1[4];
  } band_t;

  typedef struct {
    hd_job_t         job;
    hd_token_t       tok;
    hd_slot_layout_t layout;
    band_t           bands[$];
    int              blocks;
    bit              overflow;
  } tile_t;

  // expected coefficient word and the block row each word belongs to
  int unsigned expect_word [int unsigned];
  int          word_row    [int unsigned];
  bit          word_written[int unsigned];
  int          row_left    [int];
  int          row_key_comp[int];
  int          row_key_res [int];
  int          row_key_band[int];
  int          row_key_row [int];
  int          rows_total;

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

  // bands ending in the last block cell of the grid, and ROI rectangles
  // reaching past 2^32
  localparam longint GRID_END = longint'(1) << 32;

  int top_bands = 0;
  int far_rects = 0;

  function automatic longint cell_end(longint band_end, int shift);
    return ceil_pow2(band_end, shift) << shift;
  endfunction

  function automatic int band_count(ref tile_t tile, input int comp);
    int count = 0;
    foreach (tile.bands[b]) if (tile.bands[b].comp != comp) count++;
    return count;
  endfunction

  function automatic bit in_roi(band_t bd, longint x, longint y);
    for (int k = 0; k < 4; k++) begin
      if (x >= bd.roi_x0[k] && x < bd.roi_x1[k] && y >= bd.roi_y0[k] && y < bd.roi_y1[k]) return 1;
    end
    return 0;
  endfunction

  function automatic bit tile_is_irreversible(tile_t tile, int comp);
    return tile.job.comp[comp].irreversible;
  endfunction

  function automatic void build_bands(ref tile_t tile);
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
          if (bd.across > 0 && cell_end(bd.x1, bd.xcb) == GRID_END) top_bands++;
          else if (bd.across > 0 && cell_end(bd.y1, bd.ycb) == GRID_END) top_bands++;
          bd.first = first;
          bd.nb    = nb;
          if (cfg.irreversible) begin
            int eps = cfg.steps[tile.bands.size()-band_count(tile, c)][15:11];
            int mu = cfg.steps[tile.bands.size()-band_count(tile, c)][10:0];
            bd.mb    = cfg.guard + eps - 1;
            bd.recip = (longint'(1) << 36) / (2048 + mu);
            bd.shift = 38 + cfg.precision - eps;
          end else begin
            bd.mb    = cfg.guard + cfg.precision + rct + gain - 1;
            bd.recip = 1;
            bd.shift = 0;
          end
          // ROI rectangles mapped to the band
          for (int k = 0; k < 4; k++) begin
            hd_rect_t rc = tile.job.roi_rect[k];
            int       margin = cfg.irreversible ? 2 : 1;
            bd.roi_x0[k] = 0;
            bd.roi_x1[k] = 0;
            bd.roi_y0[k] = 0;
            bd.roi_y1[k] = 0;
            if (tile.job.roi_enable[k] && cfg.roi_shift != 0) begin
              if (tile.job.tx0 + longint'(rc.x1) > GRID_END || tile.job.ty0 + longint'(rc.y1) > GRID_END)
                far_rects++;
              bd.roi_x0[k] =
                  max_int(floor_pow2(longint'(tile.job.tx0) + rc.x0 - xo, nb) - margin, bd.x0);
              bd.roi_x1[k] =
                  min_int(ceil_pow2(longint'(tile.job.tx0) + rc.x1 - xo, nb) + margin, bd.x1);
              bd.roi_y0[k] =
                  max_int(floor_pow2(longint'(tile.job.ty0) + rc.y0 - yo, nb) - margin, bd.y0);
              bd.roi_y1[k] =
                  min_int(ceil_pow2(longint'(tile.job.ty0) + rc.y1 - yo, nb) + margin, bd.y1);
            end
          end
          first += bd.across * bd.down;
          tile.bands.push_back(bd);
        end
      end
    end
    tile.blocks = first;
  endfunction

  // word address of band sample (x, y), both absolute band coordinates
  function automatic int unsigned sample_addr(tile_t tile, band_t bd, longint x, longint y);
    int     bc = int'(floor_pow2(x, bd.xcb) - floor_pow2(bd.x0, bd.xcb));
    int     br = int'(floor_pow2(y, bd.ycb) - floor_pow2(bd.y0, bd.ycb));
    longint left = max_int(bd.x0, (floor_pow2(x, bd.xcb)) << bd.xcb);
    longint top = max_int(bd.y0, (floor_pow2(y, bd.ycb)) << bd.ycb);
    int     k = bd.first + br * bd.across + bc;
    return tile.layout.base + k * tile.layout.coef_stride +
        int'(((y - top) << bd.xcb) + (x - left)) * 4;
  endfunction

  // A magnitude of 2^Mb or more is stored as 2^Mb - 1
  int saturated_words = 0;

  function automatic int unsigned coef_word(int value, band_t bd, bit roi, ref bit overflow);
    longint unsigned absolute = (value < 0) ? -longint'(value) : longint'(value);
    longint unsigned magnitude = (absolute * bd.recip) >> bd.shift;
    if ((magnitude >> bd.mb) != 0) begin
      overflow  = 1'b1;
      magnitude = (longint'(1) << bd.mb) - 1;
      saturated_words++;
    end
    return {(value < 0) && magnitude != 0, roi, magnitude[29:0]};
  endfunction

  // ---------------------------------------------------------------------------
  // Random tile jobs
  // ---------------------------------------------------------------------------

  tile_t tile_queue[$];
  tile_t tile_log  [$];

  function automatic tile_t make_tile(int index);
    tile_t t;
    int    side_x = 1 + $urandom_range(min_side - 1, max_side - 1);
    int    side_y = 1 + $urandom_range(min_side - 1, max_side - 1);
    int    xcb_max = 0;
    int    ycb_max = 0;
    t.job       = '0;
    t.job.ncomp = 3'($urandom_range(1, COMPS_MAX));
    t.job.mct   = (t.job.ncomp >= 3) && ($urandom_range(0, 1) == 1);
    t.job.tx0   = $urandom_range(0, 200);
    t.job.ty0   = $urandom_range(0, 200);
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

    for (int c = 0; c < t.job.ncomp; c++) begin
      hd_comp_cfg_t cfg = '0;
      cfg.precision = 5'($urandom_range(2, 12));
      cfg.levels    = 3'($urandom_range(0, levels_max));
      cfg.xcb       = 4'($urandom_range(2, 6));
      cfg.ycb       = 4'($urandom_range(2, 6));
      if (cfg.xcb + cfg.ycb > 12) cfg.ycb = 4'(12 - cfg.xcb);
      if (fixed_cb > 0) begin
        cfg.xcb = 4'(fixed_cb);
        cfg.ycb = 4'(fixed_cb);
      end
      cfg.guard = 3'($urandom_range(1, 3));
      cfg.irreversible = (irreversible_test != 0) && ($urandom_range(0, 2) != 0);
      cfg.roi_shift = (roi_test != 0 && $urandom_range(0, 3) != 0) ? 8'($urandom_range(1, 31)) :
          8'd0;
      for (int k = 0; k < BANDS_MAX; k++) begin
        int eps = $urandom_range(cfg.precision, cfg.precision + 6);
        if (eps > 31 - cfg.guard) eps = 31 - cfg.guard;
        cfg.steps[k] = {5'(eps), 11'($urandom_range(0, 2047))};
      end
      for (int r = 0; r < 6; r++) begin
        int ppx = ($urandom_range(0, 3) == 0 && fixed_cb == 0) ? $urandom_range(1, 4) : 15;
        int ppy = ($urandom_range(0, 3) == 0 && fixed_cb == 0) ? $urandom_range(1, 4) : 15;
        cfg.precincts[r] = {4'(ppy), 4'(ppx)};
      end
      // Only a component without levels has a band reaching the grid top.
      if ((grid_top != 0 || far != 0) && (c == 0 || $urandom_range(0, 1) == 0)) cfg.levels = '0;

      t.job.comp[c] = cfg;
      xcb_max = int'(max_int(xcb_max, cfg.xcb));
      ycb_max = int'(max_int(ycb_max, cfg.ycb));
    end
    if (t.job.mct) begin
      for (int c = 1; c < 3; c++) begin
        t.job.comp[c].precision    = t.job.comp[0].precision;
        t.job.comp[c].irreversible = t.job.comp[0].irreversible;
        for (int k = 0; k < BANDS_MAX; k++) begin
          int eps = t.job.comp[c].steps[k][15:11];
          if (eps < t.job.comp[c].precision) eps = t.job.comp[c].precision;
          if (eps > 31 - t.job.comp[c].guard) eps = 31 - t.job.comp[c].guard;
          t.job.comp[c].steps[k][15:11] = 5'(eps);
        end
      end
    end
    if (roi_test) begin
      t.job.roi_enable = 4'($urandom_range(0, 15));
      for (int k = 0; k < 4; k++) begin
        int x0 = $urandom_range(0, side_x);
        int y0 = $urandom_range(0, side_y);
        t.job.roi_rect[k] = '{
            16'(x0),
            16'(y0),
            16'(x0 + $urandom_range(0, side_x)),
            16'(y0 + $urandom_range(0, side_y))
        };
        // far ends past the tile, and past 2^32 at the grid top
        if ((grid_top != 0 || far != 0) && $urandom_range(0, 1) == 0)
          t.job.roi_rect[k].x1 = 16'hFFFF - 16'($urandom_range(0, 300));
        if ((grid_top != 0 || far != 0) && $urandom_range(0, 1) == 0)
          t.job.roi_rect[k].y1 = 16'hFFFF - 16'($urandom_range(0, 300));
      end
    end
    t.tok.desc = 3'(index);
    t.tok.slot = 2'(index % 3);
    t.tok.seq = 4'(index);
    t.layout = '0;
    t.layout.coef_stride = 24'(4 << (xcb_max + ycb_max));
    // place the area just below a 4 KB page so bursts meet the boundary
    t.layout.base = 32'h1000_0000 + 32'(index) * 32'h0100_0000 + 32'h1000 -
        32'(16 * $urandom_range(0, 64));
    build_bands(t);
    return t;
  endfunction

  // ---------------------------------------------------------------------------
  // Job driver
  // ---------------------------------------------------------------------------

  task automatic quiet_inputs();
    job.valid     = 1'b0;
    job.job       = '0;
    job.tok       = '0;
    job.layout    = '0;
    coef.valid    = 1'b0;
    coef.data     = '0;
    coef.pair     = 1'b0;
    coef.comp     = '0;
    coef.res      = '0;
    coef.band     = BAND_LL;
    coef.row      = '0;
    coef.col      = '0;
    coef.row_end  = 1'b0;
    coef.comp_end = 1'b0;
    done.ready    = 1'b0;
  endtask

  task automatic drive_jobs();
    @(negedge clk);
    for (int i = 0; i < tiles; i++) begin
      job.valid  = 1'b1;
      job.job    = tile_queue[i].job;
      job.tok    = tile_queue[i].tok;
      job.layout = tile_queue[i].layout;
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
  // Coefficient driver with random band interleaving
  // ---------------------------------------------------------------------------

  typedef struct {
    int band;
    int row;
    int col;
    int count;
    int value[2];
  } beat_t;

  // with a limit on open rows, keep to the bands whose rows are under way
  function automatic int choose_band(int live[$], int next_col[int]);
    int open_rows[$];
    foreach (live[n]) if (next_col[live[n]] != 0) open_rows.push_back(n);
    if (max_open > 0 && open_rows.size() >= max_open) begin
      return open_rows[$urandom_range(0, open_rows.size()-1)];
    end
    return $urandom_range(0, live.size() - 1);
  endfunction

  task automatic drive_coef();
    @(negedge clk);
    for (int i = 0; i < tiles; i++) begin
      automatic tile_t t = tile_queue[i];
      for (int c = 0; c < t.job.ncomp; c++) begin
        automatic beat_t beats[$];
        automatic int    next_row[int];
        automatic int    next_col[int];
        automatic int    live[$];
        foreach (t.bands[b]) begin
          if (t.bands[b].comp == c && t.bands[b].across > 0) begin
            live.push_back(b);
            next_row[b] = 0;
            next_col[b] = 0;
          end
        end
        // build the beat order
        while (live.size() > 0) begin
          automatic int    pick = choose_band(live, next_col);
          automatic int    b = live[pick];
          automatic int    run = $urandom_range(1, 6);
          automatic band_t bd = t.bands[b];
          for (int n = 0; n < run && live.size() > 0; n++) begin
            automatic beat_t bt;
            automatic int    width = int'(bd.x1 - bd.x0);
            automatic int    left = width - next_col[b];
            bt.band  = b;
            bt.row   = next_row[b];
            bt.col   = next_col[b];
            bt.count = (left >= 2 && $urandom_range(0, 4) != 0) ? 2 : 1;
            for (int w = 0; w < bt.count; w++) begin
              if (tile_is_irreversible(t, c)) begin
                // Up to half the sample range, with the word's 12 fraction bits
                bt.value[w] = $urandom_range(0, (1 << (t.job.comp[c].precision + 11)) - 1) >>
                    $urandom_range(0, t.job.comp[c].precision + 11);
              end else begin
                bt.value[w] = $urandom_range(0, (1 << bd.mb) - 1) >> $urandom_range(0, bd.mb);
              end
              if ($urandom_range(0, 1)) bt.value[w] = -bt.value[w];
              if (overflow_test && $urandom_range(0, 300) == 0) bt.value[w] = 1 << bd.mb;
              if (overflow_test && tile_is_irreversible(t, c) && $urandom_range(0, 300) == 0)
                bt.value[w] = 32'h7fff_ffff;
            end
            bt.value[1] = (bt.count == 2) ? bt.value[1] : 0;
            beats.push_back(bt);
            next_col[b] += bt.count;
            if (next_col[b] == width) begin
              next_col[b] = 0;
              next_row[b]++;
              if (next_row[b] == bd.y1 - bd.y0) begin
                live.delete(pick);
                break;
              end
            end
          end
        end
        // drive on the falling edge so the handshake is sampled cleanly
        foreach (beats[n]) begin
          automatic band_t bd = t.bands[beats[n].band];
          while ($urandom_range(
              0, 99
          ) < stall_pct) begin
            coef.valid = 1'b0;
            @(negedge clk);
          end
          coef.valid    = 1'b1;
          coef.data[0]  = beats[n].value[0];
          coef.data[1]  = beats[n].value[1];
          coef.pair     = (beats[n].count == 2);
          coef.comp     = COMP_W'(c);
          coef.res      = RES_W'(bd.res);
          coef.band     = hd_band_e'(bd.band);
          coef.row      = TILE_W'(beats[n].row);
          coef.col      = TILE_W'(beats[n].col);
          coef.row_end  = (beats[n].col + beats[n].count == bd.x1 - bd.x0);
          coef.comp_end = (n == beats.size() - 1);
          #1;
          while (!coef.ready) begin
            @(negedge clk);
            #1;
          end
          @(negedge clk);
          coef.valid = 1'b0;
          for (int w = 0; w < beats[n].count; w++) begin
            automatic longint      x = bd.x0 + beats[n].col + w;
            automatic longint      y = bd.y0 + beats[n].row;
            automatic int unsigned addr = sample_addr(t, bd, x, y);
            automatic bit          ovf = 1'b0;
            expect_word[addr] = coef_word(beats[n].value[w], bd, in_roi(bd, x, y), ovf);
            if (ovf) tile_queue[i].overflow = 1'b1;
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Block-row bookkeeping
  // ---------------------------------------------------------------------------

  int row_base_id[$];

  function automatic void index_rows(int i);
    tile_t t = tile_queue[i];
    foreach (t.bands[b]) begin
      band_t bd = t.bands[b];
      if (bd.across == 0) continue;
      for (longint y = bd.y0; y < bd.y1; y++) begin
        int br = int'(floor_pow2(y, bd.ycb) - floor_pow2(bd.y0, bd.ycb));
        int id = rows_total + br;
        row_key_comp[id] = bd.comp;
        row_key_res[id]  = bd.res;
        row_key_band[id] = bd.band;
        row_key_row[id]  = br;
        if (!row_left.exists(id)) row_left[id] = 0;
        for (longint x = bd.x0; x < bd.x1; x++) begin
          int unsigned addr = sample_addr(t, bd, x, y);
          if (word_row.exists(addr)) begin
            $display("TEST FAILED: model maps two samples to 0x%08x", addr);
            $fatal(1, "model error");
          end
          word_row[addr] = id;
          row_left[id]++;
        end
      end
      rows_total += bd.down;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // AXI write slave
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned addr;
    int          beats;
  } aw_t;

  typedef struct {
    longint      due;
    int unsigned words[$];
    bit          error;
  } bresp_t;

  aw_t         aw_queue        [$];
  bresp_t      b_queue         [$];
  int unsigned burst_words     [$];
  int          beat_count = 0;
  longint      last_due = 0;
  int          expected_rows   [$];
  longint      expected_time   [$];
  int          outstanding = 0;

  function automatic void clear_slave();
    aw_queue.delete();
    b_queue.delete();
    burst_words.delete();
    beat_count = 0;
    last_due = 0;
    outstanding = 0;
    expected_rows.delete();
    expected_time.delete();
  endfunction

  initial begin
    axi.awready = 1'b0;
    axi.wready  = 1'b0;
    axi.bvalid  = 1'b0;
    axi.bresp   = AXI_RESP_OKAY;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        clear_slave();
        axi.awready <= 1'b0;
        axi.wready  <= 1'b0;
        axi.bvalid  <= 1'b0;
        continue;
      end
      // address
      if (axi.awvalid && axi.awready) begin
        automatic aw_t aw;
        aw.addr  = axi.awaddr;
        aw.beats = axi.awlen + 1;
        if (aw.addr[3:0] != 0) fail("unaligned AWADDR");
        if (axi.awlen > 15) fail("AWLEN above 15");
        if ((aw.addr >> 12) != ((aw.addr + aw.beats * 16 - 1) >> 12)) fail("burst crosses 4 KB");
        aw_queue.push_back(aw);
        outstanding++;
        if (outstanding > hd_quant_pkg::WRITES_MAX)
          fail("more write bursts outstanding than the limit");
      end
      // data
      if (axi.wvalid && axi.wready) begin
        automatic aw_t aw = aw_queue[0];
        automatic bit  is_last = (beat_count == aw.beats - 1);
        if (axi.wlast != is_last) fail("WLAST misplaced");
        if (beat_count != 0 && !is_last && axi.wstrb != '1) fail("partial strobe inside a burst");
        for (int w = 0; w < 4; w++) begin
          automatic int unsigned addr = aw.addr + beat_count * 16 + w * 4;
          if (axi.wstrb[4*w+:4] == 4'hf) begin
            if (!expect_word.exists(addr) && !word_row.exists(addr)) begin
              $display("write to 0x%08x", addr);
              fail("write outside every block sample");
            end
            if (word_written.exists(addr)) fail($sformatf("word 0x%08x written twice", addr));
            word_written[addr] = 1'b1;
            if (!expect_word.exists(addr) || expect_word[addr] != axi.wdata[32*w+:32]) begin
              $display("addr 0x%08x got 0x%08x", addr, axi.wdata[32*w+:32]);
              fail("coefficient word mismatch");
            end
            burst_words.push_back(addr);
          end else if (axi.wstrb[4*w+:4] != 4'h0) begin
            fail("strobe splits a word");
          end
        end
        beat_count++;
        if (is_last) begin
          automatic bresp_t br;
          automatic longint due = cycle + $urandom_range(4, bresp_latency_max);
          if (due <= last_due) due = last_due + 1;
          last_due = due;
          br.due   = due;
          br.words = burst_words;
          br.error = 1'b0;
          b_queue.push_back(br);
          burst_words.delete();
          beat_count = 0;
          void'(aw_queue.pop_front());
        end
      end
      // response
      if (axi.bvalid && axi.bready) begin
        automatic bresp_t br = b_queue.pop_front();
        outstanding--;
        foreach (br.words[n]) begin
          automatic int id = word_row[br.words[n]];
          row_left[id]--;
          if (row_left[id] == 0) begin
            expected_rows.push_back(id);
            expected_time.push_back(cycle);
          end
        end
      end
      if (axi.bvalid && !axi.bready) fail("BREADY low");
      axi.bvalid  <= (b_queue.size() > 0) && (b_queue[0].due <= cycle);
      axi.awready <= ($urandom_range(0, 99) >= stall_pct);
      axi.wready  <= ($urandom_range(0, 99) >= stall_pct) && (aw_queue.size() > 0);
    end
  end

  // AW stays stable until the handshake, and a burst's data never pauses
  logic        aw_hold;
  logic [31:0] aw_addr_hold;
  logic        w_open;
  always @(posedge clk) begin
    if (rst_n) begin
      if (aw_hold && !axi.awvalid) fail("AWVALID dropped");
      if (aw_hold && axi.awaddr != aw_addr_hold) fail("AWADDR changed");
      if (w_open && !axi.wvalid) fail("write data paused inside a burst");
    end
    aw_hold      <= axi.awvalid && !axi.awready;
    aw_addr_hold <= axi.awaddr;
    w_open       <= axi.wvalid && axi.wready && !axi.wlast;
  end

  // ---------------------------------------------------------------------------
  // Readiness and completion checks
  // ---------------------------------------------------------------------------

  int beats_taken = 0;
  int beats_refused = 0;
  int setup_waits = 0;
  int max_setup_waits = -1;
  bit table_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n && coef.valid && coef.ready) beats_taken++;
    if (rst_n && coef.valid && !coef.ready && dut.stream_open) beats_refused++;
    // clocks a beat waited for its band table, after the first table
    if (rst_n && !flush && dut.stream_open) table_seen <= 1'b1;
    if (rst_n && !flush && coef.valid && !dut.stream_open && table_seen) setup_waits++;
  end

  int reports = 0;
  int tiles_done = 0;
  int tiles_reported = 0;
  int report_rows_start = 0;
  int tile_rows[$];

  assign rowrdy.ready = 1'b1;

  always @(posedge clk) begin
    if (rst_n && flush && rowrdy.valid) fail("readiness reported during a flush");
    if (rst_n && !flush && rowrdy.valid) begin
      automatic int    id;
      automatic tile_t t = tile_queue[tiles_reported];
      if (expected_rows.size() == 0) begin
        $display("report c%0d r%0d b%0d row %0d", rowrdy.comp, rowrdy.res, rowrdy.band,
                 rowrdy.block_row);
        fail("report before its block row was written");
      end
      id = expected_rows.pop_front();
      if (cycle - expected_time.pop_front() > 4) fail("report late after its last response");
      if (rowrdy.comp != COMP_W'(row_key_comp[id]) || rowrdy.res != RES_W'(row_key_res[id])
          || rowrdy.band != hd_band_e'(row_key_band[id])
          || rowrdy.block_row != 10'(row_key_row[id])) begin
        $display("got c%0d r%0d b%0d row %0d, expected c%0d r%0d b%0d row %0d", rowrdy.comp,
                 rowrdy.res, rowrdy.band, rowrdy.block_row, row_key_comp[id], row_key_res[id],
                 row_key_band[id], row_key_row[id]);
        fail("report out of completion order");
      end
      if (rowrdy.slot != t.tok.slot || rowrdy.seq != t.tok.seq) fail("report token");
      reports++;
      if (rowrdy.tile_end != (reports == report_rows_start + tile_rows[tiles_reported])) begin
        fail("tile_end misplaced");
      end
      if (rowrdy.tile_end) begin
        report_rows_start += tile_rows[tiles_reported];
        tiles_reported++;
      end
    end
  end

  task automatic drive_done();
    forever begin
      @(negedge clk);
      done.ready = ($urandom_range(0, 99) >= stall_pct);
      #1;
      if (done.valid && done.ready) begin
        automatic tile_t      t = tile_queue[tiles_done];
        automatic hd_result_e want = t.overflow ? RES_COEF_OVF : RES_OK;
        if (done.tok != t.tok) fail("done token");
        if (done.result.code != want) fail($sformatf("done result %0d", done.result.code));
        if (tiles_reported <= tiles_done) fail("done before every report");
        // Every write of the tile has its response once its last report is
        // out, while writes of the next tile may be outstanding.
        tiles_done++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  int reset_at = 0;
  int flush_at = 0;

  task automatic build_tiles();
    for (int i = 0; i < tiles; i++) begin
      automatic int rows_before = rows_total;
      tile_queue.push_back(make_tile(i));
      index_rows(i);
      tile_rows.push_back(rows_total - rows_before);
    end
  endtask

  function automatic void clear_models();
    tile_queue.delete();
    tile_rows.delete();
    expect_word.delete();
    word_row.delete();
    word_written.delete();
    row_left.delete();
    row_key_comp.delete();
    row_key_res.delete();
    row_key_band.delete();
    row_key_row.delete();
    rows_total        = 0;
    reports           = 0;
    tiles_done        = 0;
    tiles_reported    = 0;
    report_rows_start = 0;
    table_seen        = 1'b0;
    clear_slave();
  endfunction

  // no port may take or offer a transfer
  task automatic check_quiet(string why);
    if (job.ready || coef.ready) fail({"input taken during ", why});
    if (rowrdy.valid || done.valid) fail({"output offered during ", why});
    if (!rst_n && (axi.awvalid || axi.wvalid || axi.bready)) fail("AXI active in reset");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("tiles=%d", tiles));
    void'($value$plusargs("side=%d", max_side));
    void'($value$plusargs("stall=%d", stall_pct));
    void'($value$plusargs("overflow=%d", overflow_test));
    void'($value$plusargs("irreversible=%d", irreversible_test));
    void'($value$plusargs("roi=%d", roi_test));
    void'($value$plusargs("open=%d", max_open));
    void'($value$plusargs("levels=%d", levels_max));
    void'($value$plusargs("cb=%d", fixed_cb));
    void'($value$plusargs("rate=%d", min_rate));
    void'($value$plusargs("setup_waits=%d", max_setup_waits));
    void'($value$plusargs("min_side=%d", min_side));
    void'($value$plusargs("blat=%d", bresp_latency_max));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("flush_at=%d", flush_at));
    void'($value$plusargs("top=%d", grid_top));
    void'($value$plusargs("far=%d", far));
    void'($urandom(seed));
    quiet_inputs();
    build_tiles();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    fork
      drive_jobs();
      drive_coef();
      drive_done();
    join_none
    if (reset_at > 0 || flush_at > 0) begin
      repeat ((reset_at > 0) ? reset_at : flush_at) @(posedge clk);
      disable fork;
      @(negedge clk);
      quiet_inputs();
      if (reset_at > 0) begin
        rst_n = 1'b0;
        repeat (4) begin
          @(negedge clk);
          check_quiet("reset");
        end
      end else begin
        flush = 1'b1;
        // hold the flush until every announced burst has its response
        do begin
          @(negedge clk);
          check_quiet("flush");
        end while (aw_queue.size() != 0 || b_queue.size() != 0 || axi.awvalid);
        repeat (3) @(negedge clk);
      end
      $display("restart after %s at cycle %0d with %0d tiles done",
               (reset_at > 0) ? "reset" : "flush", cycle, tiles_done);
      clear_models();
      build_tiles();
      rst_n = 1'b1;
      flush = 1'b0;
      fork
        drive_jobs();
        drive_coef();
        drive_done();
      join_none
    end
    fork
      begin
        wait (tiles_done == tiles);
        repeat (20) @(posedge clk);
      end
      begin
        repeat (2000000) @(posedge clk);
        $display(
            "tiles_done %0d reports %0d stream %0d coef.valid %0d ready %0d aw %0d w %0d out %0d",
            tiles_done, reports, dut.stream_open, coef.valid, coef.ready, aw_queue.size(),
            b_queue.size(), outstanding);
        fail("watchdog");
      end
    join_any
    foreach (word_row[addr]) begin
      if (!word_written.exists(addr)) fail($sformatf("word 0x%08x never written", addr));
    end
    if (expected_rows.size() != 0) fail("block rows never reported");
    foreach (tile_queue[i]) if (tile_queue[i].overflow) $display("tile %0d overflows", i);
    $display("saturated words %0d", saturated_words);
    if (overflow_test && saturated_words == 0) fail("no overflowing coefficient was driven");
    $display("bands in the last grid cell %0d, ROI rectangles past 2^32 %0d", top_bands, far_rects);
    if (grid_top != 0 && top_bands == 0) fail("no band ended in the last cell of the grid");
    if (grid_top != 0 && roi_test != 0 && far_rects == 0)
      fail("no ROI rectangle reached past 2^32");
    begin
      int roi_words = 0;
      int irreversible_comps = 0;
      int four_comp_tiles = 0;
      foreach (expect_word[a]) if (expect_word[a][30]) roi_words++;
      foreach (tile_queue[i]) begin
        if (tile_queue[i].job.ncomp == 3'(COMPS_MAX)) four_comp_tiles++;
        for (int c = 0; c < tile_queue[i].job.ncomp; c++)
        if (tile_queue[i].job.comp[c].irreversible) irreversible_comps++;
      end
      $display("ROI words %0d, irreversible components %0d, tiles of four components %0d",
               roi_words, irreversible_comps, four_comp_tiles);
    end
    $display("tiles %0d, block rows %0d, words %0d, cycles %0d", tiles, reports, word_row.num(),
             cycle);
    $display("beats taken %0d, refused while streaming %0d", beats_taken, beats_refused);
    $display("clocks a beat waited for a band table after the first %0d", setup_waits);
    if (max_setup_waits >= 0 && setup_waits > max_setup_waits) begin
      fail("band setup held the coefficient stream");
    end
    if (min_rate > 0 && beats_taken * 100 < min_rate * (beats_taken + beats_refused)) begin
      fail("coefficient stream accepted below the expected rate");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
