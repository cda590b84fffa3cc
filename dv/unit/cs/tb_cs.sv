// =============================================================================
// tb_cs.sv
// Codestream writer testbench with a memory model
// =============================================================================

module tb_cs;

  import hd_pkg::*;
  import hd_model_pkg::hd_model;
  import hd_model_pkg::hd_model_mem;
  import hd_model_pkg::bytes_t;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  hd_job_if job ();
  hd_pkt_if pkt ();
  hd_axi_wr_if axi ();
  hd_done_if done ();

  hd_cs u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .job  (job),
      .pkt  (pkt),
      .axi  (axi),
      .done (done)
  );

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  int unsigned seed = 1;
  int          tiles = 12;
  int          overflow_pct = 0;
  int          stall_pct = 30;
  longint      cycle = 0;
  int          verbose = 0;
  int          reset_tile = -1;
  int          reset_delay = 100;
  int          early_job = 0;

  function automatic int unsigned rnd(int unsigned lo, int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  task automatic fail(string why);
    $display("TEST FAILED: %s", why);
    $fatal(1, why);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 3_000_000) fail("watchdog: no progress");
    if (verbose > 1 && (cycle % 500 == 0 || (verbose > 3 && cycle > 150 && cycle < 165)))
      $display(
          "%0d state %0d marker_left %0d offset %0d pv %b pr %b pir %b fill %0d wr %b",
          cycle,
          u_dut.state,
          u_dut.marker_left,
          u_dut.offset,
          pkt.valid,
          pkt.ready,
          u_dut.pack_in_ready,
          u_dut.u_pack.fill,
          u_dut.pack_out_ready
      );
  end

  // ---------------------------------------------------------------------------
  // Memory model behind the write port
  // ---------------------------------------------------------------------------

  byte unsigned mem[longint unsigned];
  longint unsigned win_lo;
  longint unsigned win_hi;
  typedef struct {
    longint unsigned addr;
    int              beats;
  } burst_t;
  burst_t aw_q       [$];
  int     b_due      [$];
  int     w_beat = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      axi.awready <= 1'b0;
      axi.wready  <= 1'b0;
      axi.bvalid  <= 1'b0;
      axi.bresp   <= 2'b00;
      aw_q.delete();
      b_due.delete();
      w_beat = 0;
    end else begin
      if (axi.awvalid && axi.awready) begin
        burst_t b;
        b.addr  = axi.awaddr;
        b.beats = int'(axi.awlen) + 1;
        if (axi.awaddr[3:0] != 0) fail("unaligned AW");
        if ((axi.awaddr & 32'hfff) + b.beats * 16 > 4096) fail("burst crosses 4 KB");
        aw_q.push_back(b);
        if (verbose) $display("%0d AW %h len %0d", cycle, axi.awaddr, axi.awlen);
      end
      if (axi.wvalid && axi.wready) begin
        burst_t b;
        if (aw_q.size() == 0) fail("W beat before its AW");
        b = aw_q[0];
        for (int i = 0; i < 16; i++) begin
          if (axi.wstrb[i]) begin
            automatic longint unsigned a = b.addr + 16 * w_beat + i;
            if (a < win_lo || a >= win_hi) fail($sformatf("write outside output area at %h", a));
            mem[a] = axi.wdata[8*i+:8];
          end
        end
        if (axi.wlast != (w_beat == b.beats - 1)) fail("WLAST misplaced");
        w_beat++;
        if (w_beat == b.beats) begin
          void'(aw_q.pop_front());
          w_beat = 0;
          b_due.push_back(int'(cycle) + rnd(1, 40));
        end
      end
      if (axi.bvalid && axi.bready) axi.bvalid <= 1'b0;
      if ((!axi.bvalid || axi.bready) && b_due.size() != 0 && b_due[0] <= int'(cycle)) begin
        void'(b_due.pop_front());
        axi.bvalid <= 1'b1;
      end else if (axi.bvalid && axi.bready) begin
        axi.bvalid <= 1'b0;
      end
      axi.awready <= rnd(0, 99) >= stall_pct;
      axi.wready  <= rnd(0, 99) >= stall_pct;
    end
  end

  // AWVALID stays until accepted
  property p_aw_stable;
    @(posedge clk) disable iff (!rst_n) axi.awvalid && !axi.awready |=> axi.awvalid && $stable(
        axi.awaddr
    );
  endproperty
  a_aw_stable :
  assert property (p_aw_stable);

  // ---------------------------------------------------------------------------
  // Job hand-off while a tile is in flight
  // ---------------------------------------------------------------------------

  // With the next job held valid, a high job.ready between a job handshake and
  // its done handshake would take that job into a busy writer.
  bit tile_busy;
  int bursts_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      tile_busy   <= 1'b0;
      bursts_open <= 0;
    end else begin
      if (early_job != 0) begin
        if (tile_busy && job.ready) fail("job.ready high while a tile is in flight");
        if (done.valid && bursts_open != 0)
          fail($sformatf("done raised with %0d write responses outstanding", bursts_open));
      end

      bursts_open <= bursts_open + int'(axi.awvalid && axi.awready) - int'(axi.bvalid && axi.bready);
      if (job.valid && job.ready) tile_busy <= 1'b1;
      else if (done.valid && done.ready) tile_busy <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptors
  // ---------------------------------------------------------------------------

  function automatic hd_comp_cfg_t random_comp();
    hd_comp_cfg_t c;
    c              = '0;
    c.precision    = 5'(rnd(1, 16));
    c.is_signed    = 1'(rnd(0, 1));
    c.irreversible = 1'(rnd(0, 1));
    c.levels       = 3'(rnd(0, 5));
    c.xcb          = 4'(rnd(2, 6));
    c.ycb          = 4'(rnd(2, 6));
    c.style        = 6'(rnd(0, 63));
    c.guard        = 3'(rnd(1, 7));
    c.roi_shift    = (rnd(0, 2) == 0) ? 8'(rnd(1, 31)) : 8'd0;
    for (int r = 0; r < 6; r++) c.precincts[r] = {4'(rnd(1, 15)), 4'(rnd(1, 15))};
    for (int b = 0; b < int'(BANDS_MAX); b++) c.steps[b] = 16'(rnd(0, 65535));
    return c;
  endfunction

  // Later tiles keep the SIZ values and change coding fields at random.
  function automatic hd_job_t random_job(hd_job_t prev, bit first, bit last);
    hd_job_t j;
    j = first ? '0 : prev;
    if (first) begin
      j.xsiz   = $urandom;
      j.ysiz   = $urandom;
      j.xosiz  = $urandom;
      j.yosiz  = $urandom;
      j.xtsiz  = $urandom;
      j.ytsiz  = $urandom;
      j.xtosiz = $urandom;
      j.ytosiz = $urandom;
      j.ncomp  = 3'(rnd(1, 4));
      for (int c = 0; c < 4; c++) j.comp[c] = random_comp();
      j.mct = (j.ncomp >= 3) ? 1'(rnd(0, 1)) : 1'b0;
      if (rnd(0, 1) == 1) for (int c = 1; c < 4; c++) j.comp[c] = j.comp[0];
    end else begin
      for (int c = 0; c < 4; c++) begin
        hd_comp_cfg_t n;
        n = random_comp();
        n.precision = j.comp[c].precision;
        n.is_signed = j.comp[c].is_signed;
        case (rnd(
            0, 3
        ))
          0: j.comp[c] = n;
          1: j.comp[c].guard = n.guard;
          2: j.comp[c].style = n.style;
          default: ;
        endcase
      end
      if (j.mct) begin
        for (int c = 1; c < 3; c++) j.comp[c].irreversible = j.comp[0].irreversible;
      end
    end
    if (first || rnd(0, 2) == 0) begin
      j.prog   = hd_prog_e'(rnd(0, 4));
      j.layers = 5'(rnd(1, 16));
      j.sop    = 1'(rnd(0, 1));
      j.eph    = 1'(rnd(0, 1));
    end
    j.first_tile = first;
    j.last_tile  = last;
    j.tile_index = 16'($urandom);
    j.out_addr   = {$urandom, 4'd0} & 32'h0fff_fff0;
    j.out_cap    = 32'h10_0000;
    return j;
  endfunction

  // Descriptor words of a job, for the job decoder of the reference model.
  // Isot follows from the tile position, so the tile index is written as the
  // column of row zero.
  function automatic void job_words(hd_job_t job_fields, ref logic [31:0] words[128]);
    hd_comp_cfg_t c;
    foreach (words[i]) words[i] = '0;
    words[0]  = job_fields.xsiz;
    words[1]  = job_fields.ysiz;
    words[2]  = job_fields.xosiz;
    words[3]  = job_fields.yosiz;
    words[4]  = job_fields.xtsiz;
    words[5]  = job_fields.ytsiz;
    words[6]  = job_fields.xtosiz;
    words[7]  = job_fields.ytosiz;
    words[8]  = {16'd0, job_fields.tile_index};
    words[9]  = {job_fields.tiles_y, job_fields.tiles_x};
    words[10] = 32'(job_fields.ncomp) | (32'(job_fields.mct) << 3) | (32'(job_fields.prog) << 4) |
        (32'(job_fields.layers) << 8) | (32'(job_fields.sop) << 13) |
        (32'(job_fields.eph) << 14) | (32'(job_fields.first_tile) << 15) |
        (32'(job_fields.last_tile) << 16) | (32'(job_fields.tp_split) << 17);
    words[11] = 32'(job_fields.out_addr);
    words[12] = job_fields.out_cap;
    words[13] = 32'(job_fields.roi_enable);
    for (int k = 0; k < int'(ROI_RECTS); k++) begin
      words[14+2*k] = {job_fields.roi_rect[k].y0, job_fields.roi_rect[k].x0};
      words[15+2*k] = {job_fields.roi_rect[k].y1, job_fields.roi_rect[k].x1};
    end
    for (int l = 0; l < int'(LAYERS_MAX); l++) words[22+l] = job_fields.budget[l];
    for (int n = 0; n < int'(COMPS_MAX); n++) begin
      c = job_fields.comp[n];
      words[40+16*n] = 32'(c.precision) | (32'(c.is_signed) << 5) | (32'(c.irreversible) << 6) |
          (32'(c.levels) << 8) | (32'(c.xcb) << 12) | (32'(c.ycb) << 16) |
          (32'(c.style) << 20) | (32'(c.guard) << 28);
      words[41+16*n] = 32'(c.src_base);
      words[42+16*n] = 32'(c.src_stride);
      words[43+16*n] = {c.precincts[3], c.precincts[2], c.precincts[1], c.precincts[0]};
      words[44+16*n] = {8'd0, c.roi_shift, c.precincts[5], c.precincts[4]};
      for (int b = 0; b < int'(BANDS_MAX); b += 2) begin
        words[45+16*n+b/2] = {(b + 1 < int'(BANDS_MAX)) ? c.steps[b+1] : 16'd0, c.steps[b]};
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // One tile through hd_cs, compared with the model
  // ---------------------------------------------------------------------------

  hd_job_t          j;
  hd_job_t          next_job;
  bytes_t           packets     [$];
  bytes_t           expect_out;
  logic    [   7:0] expect_flags;
  int               parts;
  bit               first;
  bit               last;

  // Expected output and flags of the tile drawn last
  function automatic void run_model();
    logic [31:0] words[128];
    job_words(j, words);
    model.frame_tile(words, packets);
    expect_out   = model.out;
    expect_flags = model.flags;
  endfunction

  task automatic run_tile(int t);
    hd_result_t res;
    logic [127:0] beat;
    win_lo = j.out_addr;
    win_hi = longint'(j.out_addr) + j.out_cap;
    for (int i = 0; i < expect_out.size() + 64; i++) mem.delete(longint'(j.out_addr) + i);

    // job and plan
    if (!job.valid) begin
      @(posedge clk);
      job.job   <= j;
      job.tok   <= hd_token_t'(t);
      job.valid <= 1'b1;
    end
    do @(negedge clk); while (!job.ready);
    @(posedge clk);
    if (early_job != 0 && t + 1 < tiles) begin
      job.job <= next_job;
      job.tok <= hd_token_t'(t + 1);
    end else begin
      job.valid <= 1'b0;
    end
    repeat (rnd(0, 20)) @(posedge clk);
    pkt.plan_valid <= 1'b1;
    pkt.plan_tok   <= hd_token_t'(t);
    pkt.plan_parts <= 5'(parts);
    for (int p = 0; p < 16; p++) pkt.plan_bytes[p] <= (p < parts) ? packets[p].size() : 0;
    do @(negedge clk); while (!pkt.plan_ready);
    @(posedge clk);
    pkt.plan_valid <= 1'b0;
    if (verbose > 1)
      $display("%0d plan taken, %0d parts, first %0d", cycle, parts, packets[0].size());

    // packet bytes in beats of random size, never across a tile-part
    for (int p = 0; p < parts; p++) begin
      automatic int at = 0;
      while (at < packets[p].size()) begin
        automatic int n = rnd(1, 16);
        if (n > packets[p].size() - at) n = packets[p].size() - at;
        // one write of valid per clock, so a stall always shows
        if (rnd(0, 99) < stall_pct) begin
          pkt.valid <= 1'b0;
          do @(posedge clk); while (rnd(0, 99) < stall_pct);
        end
        pkt.valid <= 1'b1;
        pkt.count <= 5'(n);
        beat = {4{$urandom}};
        for (int i = 0; i < n; i++) beat[8*i+:8] = packets[p][at+i];
        pkt.data       <= beat;
        pkt.part_start <= (at == 0);
        if (verbose > 2) $display("%0d beat p %0d at %0d n %0d", cycle, p, at, n);
        do @(negedge clk); while (!pkt.ready);
        @(posedge clk);
        at += n;
        if (verbose > 2) $display("%0d accepted, at %0d of %0d", cycle, at, packets[p].size());
      end
    end

    pkt.valid  <= 1'b0;

    // completion
    done.ready <= 1'b1;
    do @(negedge clk); while (!done.valid);
    res = done.result;
    @(posedge clk);
    done.ready <= 1'b0;
    if (done.tok != hd_token_t'(t)) fail("token mismatch");
    if (j.out_cap < expect_out.size()) begin
      if (res.code != RES_OUT_FULL) fail("overflow not reported");
      if (res.bytes != j.out_cap) fail("overflow byte count");
    end else begin
      if (res.code != RES_OK) fail($sformatf("result code %0d", res.code));
      if (res.bytes != expect_out.size())
        fail($sformatf("tile %0d: %0d bytes, model %0d", t, res.bytes, expect_out.size()));
      if (res.flags[FLAG_EOC] != expect_flags[FLAG_EOC]) fail("EOC flag");
      if (res.flags[FLAG_MAIN_HEADER] != expect_flags[FLAG_MAIN_HEADER]) fail("MAIN_HEADER flag");
    end
    for (int i = 0; i < res.bytes; i++) begin
      automatic longint unsigned a = longint'(j.out_addr) + i;
      if (!mem.exists(a)) fail($sformatf("tile %0d: byte %0d not written", t, i));
      if (mem[a] != expect_out[i])
        fail($sformatf("tile %0d: byte %0d is %02x, model %02x", t, i, mem[a], expect_out[i]));
    end
    $display("tile %0d: %0d bytes, %0d tile-parts, first %0d last %0d, cap %0d", t, res.bytes,
             parts, first, last, j.out_cap);
  endtask

  // Reset in mid-tile. The main header is lost with it, so the tile is sent
  // again as the first tile of a new image.
  task automatic reset_and_restart();
    rst_n          <= 1'b0;
    job.valid      <= 1'b0;
    pkt.plan_valid <= 1'b0;
    pkt.valid      <= 1'b0;
    done.ready     <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    model = new(model_mem);
    j.first_tile = 1'b1;
    first = 1'b1;
    run_model();
  endtask

  // ---------------------------------------------------------------------------
  // Tile sequence
  // ---------------------------------------------------------------------------

  hd_model_mem model_mem;
  hd_model     model;

  // Next tile, drawn after the model has seen the previous one
  task automatic draw_tile(int t);
    first = (t == 0) || (rnd(0, 5) == 0);
    last = (t == tiles - 1) || (rnd(0, 5) == 0);
    j = random_job(j, first, last);
    parts = rnd(1, 16);
    packets.delete();
    for (int p = 0; p < parts; p++) begin
      automatic bytes_t q;
      automatic int n = rnd(1, (rnd(0, 4) == 0) ? 900 : 60);
      for (int i = 0; i < n; i++) q.push_back(byte'($urandom));
      packets.push_back(q);
    end
    run_model();
    if (rnd(0, 99) < overflow_pct) j.out_cap = rnd(0, expect_out.size() - 1);
  endtask

  // One drawn tile, kept while the tile before it runs
  class tile_case;
    hd_job_t          descriptor;
    bit               first_tile;
    bit               last_tile;
    bytes_t           tile_packets[$];
    bytes_t           expected;
    logic    [   7:0] expected_flags;
  endclass

  function automatic tile_case capture();
    capture              = new();
    capture.descriptor     = j;
    capture.first_tile     = first;
    capture.last_tile      = last;
    capture.tile_packets   = packets;
    capture.expected       = expect_out;
    capture.expected_flags = expect_flags;
  endfunction

  function automatic void load(tile_case c);
    j            = c.descriptor;
    first        = c.first_tile;
    last         = c.last_tile;
    packets      = c.tile_packets;
    parts        = c.tile_packets.size();
    expect_out   = c.expected;
    expect_flags = c.expected_flags;
  endfunction

  // The next descriptor is offered while the current tile runs, so tile t + 1
  // is drawn, and run through the model, before tile t starts.
  task automatic run_early();
    tile_case current;
    tile_case ahead;

    draw_tile(0);
    for (int t = 0; t < tiles; t++) begin
      current = capture();
      if (t + 1 < tiles) begin
        draw_tile(t + 1);
        ahead    = capture();
        next_job = j;
        load(current);
      end

      run_tile(t);
      if (t + 1 < tiles) load(ahead);
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("tiles=%d", tiles));
    void'($value$plusargs("overflow=%d", overflow_pct));
    void'($value$plusargs("stall=%d", stall_pct));
    void'($value$plusargs("verbose=%d", verbose));
    void'($value$plusargs("reset_tile=%d", reset_tile));
    void'($value$plusargs("reset_delay=%d", reset_delay));
    void'($value$plusargs("early_job=%d", early_job));
    void'($urandom(seed));
    model_mem      = new();
    model          = new(model_mem);
    job.valid      = 1'b0;
    pkt.plan_valid = 1'b0;
    pkt.valid      = 1'b0;
    done.ready     = 1'b0;
    job.tok        = '0;
    job.layout     = '0;
    j              = '0;
    rst_n          = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // The look-ahead model run would be stale after a reset.
    if (early_job != 0 && reset_tile >= 0) fail("early_job cannot be combined with reset_tile");

    if (early_job != 0) begin
      run_early();
    end else begin
      for (int t = 0; t < tiles; t++) begin
        draw_tile(t);
        if (t == reset_tile) begin
          fork
            run_tile(t);
            repeat (reset_delay) @(posedge clk);
          join_any
          disable fork;
          $display("reset in tile %0d after %0d clocks, state %s", t, reset_delay,
                   u_dut.state.name());
          reset_and_restart();
        end
        run_tile(t);
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
