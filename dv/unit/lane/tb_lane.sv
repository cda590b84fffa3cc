// =============================================================================
// tb_lane.sv
// Smoke test of one assembled lane behind an AXI memory
// =============================================================================

module tb_lane;

  import hd_pkg::*;
  import hd_model_pkg::hd_model;
  import hd_model_pkg::hd_model_mem;
  import hd_model_pkg::hd_model_block;

  // One block with its expected results and DRAM areas
  class lane_block;
    int                   number;
    int unsigned          xcb;
    int unsigned          width;
    int unsigned          height;
    hd_band_e             band;
    int unsigned          mb;
    bit            [ 5:0] style;
    bit            [31:0] coef      [64] [64];
    int unsigned          code_area;
    int                   log_weight;
    hd_model_block        expected;
    hd_sym_t              syms      [  $];
    int unsigned          area_lo;
    int unsigned          area_hi;
    int unsigned          table_lo;
    int unsigned          table_hi;

    function bit owns(int unsigned addr);
      return (addr >= area_lo && addr < area_hi) || (addr >= table_lo && addr < table_hi);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  int unsigned     seed = 1;
  int              blocks = 16;
  int              stall_pct = 30;
  int              flush_every = 0;
  int              reset_every = 0;
  int              interrupted = 0;
  int unsigned     rng_state;
  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;

  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  logic            flush = 1'b0;

  always #5 clk = !clk;

  // ---------------------------------------------------------------------------
  // Lane
  // ---------------------------------------------------------------------------

  hd_lane_if ctl ();
  hd_axi_wr_if axi ();

  hd_lane #(
      .CB_MAX_LOG2(6),
      .LANE_ID    (3)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(flush),
      .ctl  (ctl),
      .axi  (axi)
  );

  function automatic int unsigned rnd(int unsigned range);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return (range == 0) ? 0 : rng_state % range;
  endfunction

  function automatic void fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endfunction

  // ---------------------------------------------------------------------------
  // AXI memory
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned addr;
    int unsigned len;
    int          owner;
  } burst_t;

  byte unsigned    memory              [int unsigned];
  burst_t          bursts              [$];
  longint unsigned b_due               [$];
  int              b_owner             [$];
  int              b_current = -1;
  int unsigned     w_beat = 0;
  int              outstanding = 0;
  int              max_outstanding = 0;
  lane_block       in_flight           [$];
  int              overlapped = 0;

  // block whose areas hold an address, or -1
  function automatic int owner_of(int unsigned addr);
    foreach (in_flight[k]) begin
      if (in_flight[k].owns(addr)) begin
        return in_flight[k].number;
      end
    end
    return -1;
  endfunction

  function automatic bit writes_pending(int number);
    foreach (bursts[k]) begin
      if (bursts[k].owner == number) begin
        return 1'b1;
      end
    end
    foreach (b_owner[k]) begin
      if (b_owner[k] == number) begin
        return 1'b1;
      end
    end
    return axi.bvalid && b_current == number;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      // the memory system is reset with the encoder
      axi.awready <= 1'b0;
      axi.wready  <= 1'b0;
      axi.bvalid  <= 1'b0;
      axi.bresp   <= AXI_RESP_OKAY;
      bursts.delete();
      b_due.delete();
      b_owner.delete();
      b_current   = -1;
      outstanding = 0;
      w_beat      = 0;
    end else begin
      // address channel
      if (axi.awvalid && axi.awready) begin
        burst_t burst;
        burst.addr  = axi.awaddr;
        burst.len   = axi.awlen;
        burst.owner = owner_of(axi.awaddr);
        if (burst.addr[3:0] != 0 || burst.len > 15 ||
            (burst.addr >> 12) != ((burst.addr + 16 * burst.len) >> 12)) begin
          fail($sformatf("bad burst at %08h length %0d", burst.addr, burst.len + 1));
        end
        bursts.push_back(burst);
        outstanding++;
        if (outstanding > max_outstanding) begin
          max_outstanding = outstanding;
        end
      end

      // data channel
      if (axi.wvalid && axi.wready) begin
        int unsigned addr;
        if (bursts.size() == 0) begin
          fail("write data ahead of its address");
        end
        addr = bursts[0].addr + 16 * w_beat;
        for (int i = 0; i < 16; i++) begin
          if (axi.wstrb[i]) begin
            int unsigned byte_addr;
            byte_addr = addr + i;
            if (owner_of(byte_addr) != bursts[0].owner || bursts[0].owner < 0) begin
              fail($sformatf("write at %08h outside its block's areas", byte_addr));
            end
            memory[byte_addr] = axi.wdata[8*i+:8];
          end
        end
        if (axi.wlast != (w_beat == bursts[0].len)) begin
          fail("WLAST out of place");
        end
        if (axi.wlast) begin
          b_owner.push_back(bursts[0].owner);
          void'(bursts.pop_front());
          w_beat = 0;
          b_due.push_back(cycle + 1 + rnd(40));
        end else begin
          w_beat++;
        end
        last_progress <= cycle;
      end

      // responses in order, after a random delay
      if (axi.bvalid && axi.bready) begin
        outstanding--;
      end
      if ((!axi.bvalid || axi.bready) && b_due.size() != 0 && b_due[0] <= cycle) begin
        void'(b_due.pop_front());
        b_current = b_owner.pop_front();
        axi.bvalid <= 1'b1;
      end else if (axi.bready) begin
        axi.bvalid <= 1'b0;
      end
      axi.awready <= rnd(100) >= stall_pct;
      axi.wready  <= rnd(100) >= stall_pct;
    end
  end

  // ---------------------------------------------------------------------------
  // Block generation and expected results
  // ---------------------------------------------------------------------------

  hd_model_mem model_mem;
  hd_model     model;
  lane_block   coding;
  int          total_passes = 0;
  int          total_bytes = 0;
  int          stopped_blocks = 0;

  function automatic lane_block new_block(int number);
    lane_block   blk;
    int unsigned ycb;
    int unsigned density;
    int unsigned planes;
    int unsigned table_size;

    blk        = new();
    blk.number = number;
    blk.xcb    = 2 + rnd(5);
    ycb        = 2 + rnd(5);
    if (blk.xcb + ycb > 12) begin
      ycb = 12 - blk.xcb;
    end
    blk.width  = (rnd(4) == 0) ? 1 + rnd(1 << blk.xcb) : (1 << blk.xcb);
    blk.height = (rnd(4) == 0) ? 1 + rnd(1 << ycb) : (1 << ycb);
    blk.band   = hd_band_e'(rnd(4));
    blk.mb     = 1 + rnd(12);
    blk.style  = (rnd(2) == 0) ? 6'(rnd(64)) : 6'd0;
    density    = rnd(4);
    for (int y = 0; y < 64; y++) begin
      for (int x = 0; x < 64; x++) begin
        bit [29:0] mag;
        bit        sign;
        mag = 30'(rnd(1 << blk.mb));
        if (density == 0 || rnd(4) < density) begin
          mag = mag >> rnd(blk.mb + 1);
        end
        // every seventh block is all zero and codes no pass
        if (number % 7 == 3) begin
          mag = '0;
        end
        sign           = (mag != 0) && rnd(2);
        blk.coef[y][x] = {sign, 1'b0, mag};
      end
    end

    // code area from the slot formula, tiny for a few blocks
    planes = blk.mb;
    blk.code_area = 16 * ((((1 << (blk.xcb + ycb)) * (planes + 2) * 9) / 64 +
                           8 * (3 * planes - 2) + 32 + 15) / 16);
    if (number % 5 == 4) begin
      blk.code_area = 8 + rnd(40);
    end
    blk.log_weight = int'(rnd(4000)) - 1000;
    expect_block(blk);

    blk.area_lo  = 32'h1000_0000 + 32'h10000 * number + 16 * rnd(200);
    blk.area_hi  = blk.area_lo + blk.code_area;
    blk.table_lo = 32'h2000_0000 + 32'h1000 * number + 16 * rnd(100);
    table_size   = 16 + 8 * blk.expected.passes + 8;
    blk.table_hi = blk.table_lo + 16 * ((table_size + 15) / 16);
    return blk;
  endfunction

  // Code bytes and pass table from the lane entry of the reference model,
  // coded into the block's own area. The bit-plane coder sends every pass
  // whatever the area, so the symbols come from a second coding without one.
  function automatic void expect_block(lane_block blk);
    hd_blk_t              params;
    logic          [31:0] words     [];
    hd_model_block        unbounded;
    hd_sym_t              s;

    params            = '0;
    params.index      = BLOCK_W'(blk.number * 7);
    params.band       = blk.band;
    params.width      = 7'(blk.width);
    params.height     = 7'(blk.height);
    params.xcb        = 3'(blk.xcb);
    params.mb         = PLANE_W'(blk.mb);
    params.style      = blk.style;
    params.log_weight = LOGW_W'(blk.log_weight);
    params.code_area  = 24'(blk.code_area);
    words             = new[blk.height << blk.xcb];
    foreach (words[i]) words[i] = '0;
    for (int y = 0; y < int'(blk.height); y++)
    for (int x = 0; x < int'(blk.width); x++) words[(y<<blk.xcb)+x] = blk.coef[y][x];
    blk.expected     = model.code_lane_block(params, words);
    params.code_area = '0;
    unbounded        = model.code_lane_block(params, words);

    foreach (unbounded.syms[i]) begin
      s          = '0;
      s.op       = unbounded.syms[i].op;
      s.cx       = CX_W'(unbounded.syms[i].cx);
      s.d        = unbounded.syms[i].d;
      s.term     = unbounded.syms[i].term;
      s.reset    = unbounded.syms[i].reset;
      s.raw_next = unbounded.syms[i].raw_next;
      blk.syms.push_back(s);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Symbol monitor
  // ---------------------------------------------------------------------------

  // Symbols into the MQ coder are compared with the model's symbol stream, so
  // a failure names the unit that differs first.
  int sym_seen = 0;


  always @(posedge clk) begin
    if (rst_n && u_dut.symbols.valid && u_dut.symbols.ready) begin
      hd_sym_t expected;
      if (coding == null || sym_seen >= coding.syms.size()) begin
        fail("symbol past the end of the block");
      end
      expected = coding.syms[sym_seen];
      if (u_dut.symbols.sym !== expected) begin
        fail($sformatf(
             "symbol %0d: got op %0d cx %0d d %0d term %0d reset %0d raw %0d, model op %0d cx %0d d %0d term %0d reset %0d raw %0d",
             sym_seen,
             u_dut.symbols.sym.op,
             u_dut.symbols.sym.cx,
             u_dut.symbols.sym.d,
             u_dut.symbols.sym.term,
             u_dut.symbols.sym.reset,
             u_dut.symbols.sym.raw_next,
             expected.op,
             expected.cx,
             expected.d,
             expected.term,
             expected.reset,
             expected.raw_next
             ));
      end
      sym_seen++;
    end
  end

  // ---------------------------------------------------------------------------
  // Lane control
  // ---------------------------------------------------------------------------

  task automatic fill_block(lane_block blk);
    int unsigned beats;
    beats = blk.height << (blk.xcb - 2);
    while (!ctl.idle) begin
      @(negedge clk);
    end
    for (int unsigned b = 0; b < beats; b++) begin
      int unsigned row;
      int unsigned col;
      while (rnd(
          4
      ) == 0) begin
        ctl.fill_valid <= 1'b0;
        @(negedge clk);
      end
      row = b >> (blk.xcb - 2);
      col = (b << 2) & ((1 << blk.xcb) - 1);
      ctl.fill_valid <= 1'b1;
      ctl.fill_addr  <= 10'(b);
      for (int j = 0; j < 4; j++) begin
        ctl.fill_data[32*j+:32] <= blk.coef[row][col+j];
      end
      @(negedge clk);
    end
    ctl.fill_valid <= 1'b0;
  endtask

  task automatic start_block(lane_block blk);
    hd_blk_t record;
    record            = '0;
    record.slot       = SLOT_W'(blk.number % 3);
    record.seq        = 4'(blk.number);
    record.index      = BLOCK_W'(blk.number * 7);
    record.band       = blk.band;
    record.width      = 7'(blk.width);
    record.height     = 7'(blk.height);
    record.xcb        = 3'(blk.xcb);
    record.mb         = PLANE_W'(blk.mb);
    record.style      = blk.style;
    record.log_weight = LOGW_W'(blk.log_weight);
    record.code_addr  = blk.area_lo;
    record.code_area  = 24'(blk.code_area);
    record.table_addr = blk.table_lo;
    ctl.blk         <= record;
    ctl.start_valid <= 1'b1;
    while (!ctl.start_ready) begin
      @(negedge clk);
    end
    if (in_flight.size() != 0) begin
      overlapped++;
    end
    in_flight.push_back(blk);
    coding   = blk;
    sym_seen = 0;
    @(negedge clk);
    ctl.start_valid <= 1'b0;
  endtask

  // Blocks are filled and started as soon as the lane takes them, while
  // earlier blocks still finish. A block picked for a flush or a reset runs
  // alone, so the interruption abandons exactly that block.
  task automatic run_block(int number);
    lane_block       blk;
    longint unsigned started;
    bit              interrupt;

    blk = new_block(number);
    interrupt = (flush_every != 0 && number % flush_every == flush_every - 1) ||
        (reset_every != 0 && number % reset_every == reset_every - 1);
    if (!interrupt) begin
      fill_block(blk);
      start_block(blk);
      last_progress = cycle;
      return;
    end

    while (in_flight.size() != 0) begin
      @(negedge clk);
    end
    fill_block(blk);
    start_block(blk);
    started = cycle;
    begin
      int unsigned delay;
      delay = 1 + rnd(1500);
      while (in_flight.size() != 0 && !ctl.done_valid && cycle - started < delay) begin
        @(negedge clk);
      end
      if (in_flight.size() != 0 && !ctl.done_valid) begin
        if (reset_every != 0 && number % reset_every == reset_every - 1) begin
          rst_n <= 1'b0;
          repeat (2 + rnd(4)) @(negedge clk);
          rst_n <= 1'b1;
        end else begin
          interrupt_flush();
        end
        in_flight.delete();
        coding = null;
        interrupted++;
        last_progress = cycle;
      end
    end
    while (in_flight.size() != 0) begin
      @(negedge clk);
    end
  endtask

  // Completions in start order, each checked against its block's expected
  // results.
  // The check runs in the clock that done_valid is seen, before done_ready.
  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && !flush && ctl.done_valid && in_flight.size() != 0) begin
        lane_block blk;
        blk = in_flight[0];
        if (writes_pending(blk.number)) begin
          fail($sformatf("block %0d completed with its writes outstanding", blk.number));
        end
        check_block(blk, ctl.done);
        repeat (rnd(5)) @(negedge clk);
        if (rst_n && !flush && in_flight.size() != 0 && in_flight[0] == blk) begin
          ctl.done_ready <= 1'b1;
          @(negedge clk);
          ctl.done_ready <= 1'b0;
          void'(in_flight.pop_front());
          last_progress = cycle;
        end
      end else if (rst_n && !flush && ctl.done_valid) begin
        fail("completion with no block in the lane");
      end
    end
  end

  // Flush is held until the memory side is quiet, as the controller does
  task automatic interrupt_flush();
    flush <= 1'b1;
    repeat (2) @(negedge clk);
    while (bursts.size() != 0 || b_due.size() != 0 || axi.bvalid || axi.awvalid || axi.wvalid) begin
      @(negedge clk);
    end
    repeat (1 + rnd(20)) @(negedge clk);
    if (ctl.done_valid || ctl.busy) begin
      fail("lane still busy after a flush");
    end
    flush <= 1'b0;
  endtask

  function automatic byte unsigned read_byte(int unsigned addr);
    if (!memory.exists(addr)) begin
      fail($sformatf("byte at %08h never written", addr));
    end
    return memory[addr];
  endfunction

  function automatic logic [63:0] read_word(int unsigned addr);
    logic [63:0] word;
    for (int i = 0; i < 8; i++) begin
      word[8*i+:8] = read_byte(addr + i);
    end
    return word;
  endfunction

  function automatic void check_block(lane_block blk, hd_blk_done_t done);
    logic [63:0] word;
    int          final_length;
    int          number;

    number       = blk.number;
    final_length = blk.expected.final_length();
    if (done.index != BLOCK_W'(number * 7) || done.passes != PASS_W'(blk.expected.passes) ||
        done.length != LEN_W'(final_length) || done.area_overflow != blk.expected.area_overflow ||
        done.slot != SLOT_W'(number % 3) || done.seq != 4'(number)) begin
      fail($sformatf(
           "block %0d: completion passes %0d length %0d overflow %0d, expected %0d %0d %0d",
           number,
           done.passes,
           done.length,
           done.area_overflow,
           blk.expected.passes,
           final_length,
           blk.expected.area_overflow
           ));
    end

    // code bytes
    for (int i = 0; i < final_length; i++) begin
      if (read_byte(blk.area_lo + i) != blk.expected.data[i]) begin
        for (int p = 0; p < blk.expected.passes; p++) begin
          $display("pass %0d: term %0d length %0d", p, blk.expected.term[p],
                   blk.expected.length[p]);
        end
        for (int j = (i > 6 ? i - 6 : 0); j < i + 6 && j < final_length; j++) begin
          $display("byte %0d: got %02h expected %02h", j, read_byte(blk.area_lo + j),
                   blk.expected.data[j]);
        end
        fail($sformatf(
             "block %0d code byte %0d: got %02h, expected %02h",
             number,
             i,
             read_byte(
                 blk.area_lo + i
             ),
             blk.expected.data[i]
             ));
      end
    end

    // summary
    word = read_word(blk.table_lo);
    if (word[7:0] != 8'(blk.expected.passes) || word[15:8] != 8'(blk.expected.zero_planes) ||
        word[16] != blk.expected.area_overflow || word[63:32] != 32'(final_length)) begin
      fail($sformatf("block %0d summary %016h", number, word));
    end
    word = read_word(blk.table_lo + 8);
    if (word[31:0] != 32'(blk.expected.hull_points) || word[63:32] != 32'(number * 7)) begin
      fail($sformatf("block %0d summary hull points and index %016h", number, word));
    end

    // pass entries
    for (int p = 0; p < blk.expected.passes; p++) begin
      word = read_word(blk.table_lo + 16 + 8 * p);
      if (word[23:0] != 24'(blk.expected.length[p]) || word[24] != blk.expected.term[p] ||
          word[25] != blk.expected.hull[p] || word[47:32] != 16'(blk.expected.slope[p]) ||
          word[63:48] != 16'd0) begin
        fail($sformatf(
             "block %0d pass %0d entry %016h, expected length %0d term %0d hull %0d slope %0d",
             number,
             p,
             word,
             blk.expected.length[p],
             blk.expected.term[p],
             blk.expected.hull[p],
             blk.expected.slope[p]
             ));
      end
    end
    total_passes += blk.expected.passes;
    total_bytes += final_length;
    if (blk.expected.area_overflow) begin
      stopped_blocks++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Run control
  // ---------------------------------------------------------------------------

  longint unsigned mq_clocks = 0;
  longint unsigned busy_clocks = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (ctl.mq_active) begin
      mq_clocks <= mq_clocks + 1;
    end
    if (ctl.busy) begin
      busy_clocks <= busy_clocks + 1;
    end
    if (cycle - last_progress > 500000) begin
      fail("watchdog: no progress");
    end
  end

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("blocks=%d", blocks));
    void'($value$plusargs("stall=%d", stall_pct));
    void'($value$plusargs("flush_every=%d", flush_every));
    void'($value$plusargs("reset_every=%d", reset_every));
    rng_state = seed * 32'h9e3779b9 + 32'h2468ace;
    model_mem = new();
    model     = new(model_mem);
    if (rng_state == 0) begin
      rng_state = 1;
    end
    ctl.fill_valid  = 1'b0;
    ctl.start_valid = 1'b0;
    ctl.done_ready  = 1'b0;
    ctl.blk         = '0;
    ctl.fill_addr   = '0;
    ctl.fill_data   = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    for (int n = 0; n < blocks; n++) begin
      run_block(n);
    end
    while (in_flight.size() != 0) begin
      @(negedge clk);
    end
    $display(
        "lane: seed %0d, %0d blocks, %0d started behind another, %0d interrupted, %0d passes, %0d code bytes, %0d stopped blocks, %0d of %0d busy clocks with an MQ pair, up to %0d writes outstanding",
        seed, blocks, overlapped, interrupted, total_passes, total_bytes, stopped_blocks,
        mq_clocks, busy_clocks, max_outstanding);
    if (overlapped == 0 && blocks > 4 && flush_every == 0 && reset_every == 0) begin
      fail("no block started while another was finishing");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
