// =============================================================================
// tb_ingest.sv
// Unit testbench of the pixel fetch
// =============================================================================

module tb_ingest;

  import hd_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;

  always #5 clk = !clk;

  hd_job_if job ();
  hd_axi_rd_if axi ();
  hd_pix_if pix ();

  hd_ingest dut (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(flush),
      .job  (job),
      .axi  (axi),
      .pix  (pix)
  );

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  localparam int LATENCY = 100;
  localparam int OUTSTANDING_MAX = 8;

  string  test_name;
  int     seed;
  int     ar_stall;
  int     r_stall;
  int     out_stall;
  int     error_rate;
  int     grid_top;
  longint cycle;
  bit     abort;
  bit     checking;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void finish_fail(string why);
    $display("TEST FAILED: %s", why);
    $fatal(1, why);
  endfunction

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      if (cycle > 3_000_000) finish_fail("watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Memory contents, a fixed function of the address
  // ---------------------------------------------------------------------------

  int unsigned memory_key;

  function automatic logic [7:0] mem_byte(logic [31:0] addr);
    logic [31:0] h;
    h = (addr ^ memory_key) * 32'h9E3779B1;
    h = h ^ (h >> 15);
    h = h * 32'h85EBCA77;
    return h[23:16];
  endfunction

  // ---------------------------------------------------------------------------
  // AXI read slave: 100-clock latency, random gaps, in-order data
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [31:0] addr;
    int          beats;
    longint      due;
  } burst_t;

  burst_t burst_queue [$];
  int     outstanding;
  int     bursts_seen;
  int     beat_index;

  initial begin
    axi.arready = 1'b0;
    axi.rvalid  = 1'b0;
    axi.rlast   = 1'b0;
    axi.rresp   = '0;
    axi.rdata   = '0;
    outstanding = 0;
    bursts_seen = 0;
    beat_index  = 0;
    forever begin
      bit ar_taken;
      bit r_taken;
      @(negedge clk);
      if (!rst_n) begin
        burst_queue.delete();
        outstanding = 0;
        beat_index  = 0;
        axi.arready = 1'b0;
        axi.rvalid  = 1'b0;
        continue;
      end

      // read data
      axi.rvalid = 1'b0;
      axi.rlast  = 1'b0;
      if (burst_queue.size() != 0 && burst_queue[0].due <= cycle && $urandom_range(
              99, 0
          ) >= r_stall) begin
        logic [31:0] addr;
        addr = burst_queue[0].addr + 32'(16 * beat_index);
        for (int b = 0; b < 16; b++) axi.rdata[8*b+:8] = mem_byte(addr + 32'(b));
        axi.rvalid = 1'b1;
        axi.rlast  = (beat_index == burst_queue[0].beats - 1);
        axi.rresp  = ($urandom_range(999, 0) < error_rate) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end
      if (axi.rvalid && !axi.rready) finish_fail("RREADY low with read data valid");

      // read address
      axi.arready = ($urandom_range(99, 0) >= ar_stall);
      ar_taken = axi.arvalid && axi.arready;
      r_taken = axi.rvalid && axi.rready;
      if (ar_taken) begin
        burst_t b;
        b.addr  = axi.araddr;
        b.beats = int'(axi.arlen) + 1;
        b.due   = cycle + LATENCY;
        if (b.addr[3:0] != 0) finish_fail($sformatf("unaligned burst %h", b.addr));
        if (axi.arlen > 8'd15) finish_fail("burst longer than 16 beats");
        if ((b.addr >> 12) != ((b.addr + 32'(16 * b.beats) - 1) >> 12)) begin
          finish_fail($sformatf("burst %h of %0d beats crosses 4 KB", b.addr, b.beats));
        end
        burst_queue.push_back(b);
        outstanding++;
        bursts_seen++;
        if (outstanding > OUTSTANDING_MAX) finish_fail("more than 8 bursts outstanding");
      end
      if (r_taken) begin
        if (axi.rlast) begin
          void'(burst_queue.pop_front());
          beat_index = 0;
          outstanding--;
        end else begin
          beat_index++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tile and expected samples, from the interface and encoder specifications
  // ---------------------------------------------------------------------------

  class ingest_tile;
    logic [31:0] xosiz,           yosiz, tx0, ty0, tx1, ty1;
    int          ncomp;
    bit          mct;
    int          precision   [4];
    bit          is_signed   [4];
    bit          irreversible[4];
    logic [31:0] base        [4];
    logic [31:0] stride      [4];

    function automatic int sample (int c, logic [31:0] x, logic [31:0] y);
      logic [31:0] addr;
      logic [15:0] raw;
      int          b;
      int          value;
      addr = base[c] + (y - yosiz) * stride[c] + 2 * (x - xosiz);
      raw = {mem_byte(addr + 1), mem_byte(addr)};
      b = precision[c];
      value = int'(raw) & ((1 << b) - 1);
      if (is_signed[c]) begin
        if (value >= (1 << (b - 1))) value -= (1 << b);
      end else begin
        value -= (1 << (b - 1));
      end
      return value;
    endfunction

    function automatic int expected(int c, logic [31:0] x, logic [31:0] y);
      int r, g, b;
      longint sum;
      if (!(mct && c < 3)) begin
        return irreversible[c] ? sample (c, x, y) * 8192 : sample (c, x, y);
      end
      r = sample (0, x, y);
      g = sample (1, x, y);
      b = sample (2, x, y);
      if (!irreversible[c]) begin
        case (c)
          0: return (r + 2 * g + b) >>> 2;
          1: return b - g;
          default: return r - g;
        endcase
      end
      // ICT in Q24 on 64-bit products
      case (c)
        0: sum = 5016388 * longint'(r) + 9848226 * longint'(g) + 1912603 * longint'(b);
        1: sum = -2831155 * longint'(r) - 5557621 * longint'(g) + 8388608 * longint'(b);
        default: sum = 8388608 * longint'(r) - 7024453 * longint'(g) - 1364155 * longint'(b);
      endcase
      return int'((sum + 1024) >>> 11);
    endfunction
  endclass

  ingest_tile tile;

  function automatic void random_tile(int max_width, int max_height);
    int w, h;
    tile = new();
    w = $urandom_range(max_width, 1);
    h = $urandom_range(max_height, 1);
    tile.xosiz = $urandom_range(5000, 0);
    tile.yosiz = $urandom_range(5000, 0);
    tile.tx0 = tile.xosiz + $urandom_range(3000, 0);
    tile.ty0 = tile.yosiz + $urandom_range(3000, 0);
    tile.tx1 = tile.tx0 + w;
    tile.ty1 = tile.ty0 + h;
    // tiles ending in the last columns or rows of the grid
    if (grid_top[0]) begin
      tile.tx1   = 32'hFFFF_FFFF - 32'($urandom_range(3, 0));
      tile.tx0   = tile.tx1 - 32'(w);
      tile.xosiz = tile.tx0 - 32'($urandom_range(3000, 0));
    end
    if (grid_top[1]) begin
      tile.ty1   = 32'hFFFF_FFFF - 32'($urandom_range(3, 0));
      tile.ty0   = tile.ty1 - 32'(h);
      tile.yosiz = tile.ty0 - 32'($urandom_range(3000, 0));
    end
    tile.ncomp = $urandom_range(4, 1);
    tile.mct   = (tile.ncomp >= 3) && $urandom_range(1, 0);
    for (int c = 0; c < 4; c++) begin
      tile.precision[c] = $urandom_range(16, 1);
      tile.is_signed[c] = $urandom_range(1, 0);
      tile.irreversible[c] = $urandom_range(1, 0);
      tile.base[c] = {$urandom(), 1'b0};
      tile.stride[c] = 32'(2 * (int'(tile.tx1 - tile.xosiz) + $urandom_range(300, 0)));
    end
    if (tile.mct) begin
      for (int c = 1; c < 3; c++) begin
        tile.precision[c] = tile.precision[0];
        tile.is_signed[c] = tile.is_signed[0];
        tile.irreversible[c] = tile.irreversible[0];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Job and stream checker
  // ---------------------------------------------------------------------------

  task automatic give_job();
    bit taken;
    job.job = '0;
    job.job.xosiz = tile.xosiz;
    job.job.yosiz = tile.yosiz;
    job.job.tx0 = tile.tx0;
    job.job.ty0 = tile.ty0;
    job.job.tx1 = tile.tx1;
    job.job.ty1 = tile.ty1;
    job.job.ncomp = 3'(tile.ncomp);
    job.job.mct = tile.mct;
    for (int c = 0; c < 4; c++) begin
      job.job.comp[c].precision = 5'(tile.precision[c]);
      job.job.comp[c].is_signed = tile.is_signed[c];
      job.job.comp[c].irreversible = tile.irreversible[c];
      job.job.comp[c].src_base = tile.base[c];
      job.job.comp[c].src_stride = tile.stride[c];
    end
    job.valid = 1'b1;
    do begin
      taken = job.ready;
      @(negedge clk);
    end while (!taken && !abort);
    job.valid = 1'b0;
  endtask

  longint first_cycle;
  longint last_cycle;
  int     beats_received;

  task automatic check_tile();
    checking = 1'b1;
    for (int c = 0; c < tile.ncomp; c++) begin
      for (logic [31:0] y = tile.ty0; y < tile.ty1; y++) begin
        logic [31:0] x;
        x = tile.tx0;
        while (x < tile.tx1) begin
          logic [32:0] right;
          bit          pair;
          bit          taken;
          int e0, e1;
          right = 33'(x | 1) + 33'd1;
          if (right > 33'(tile.tx1)) right = 33'(tile.tx1);
          pair = (right - 33'(x) == 33'd2);
          e0   = tile.expected(c, x, y);
          e1   = pair ? tile.expected(c, x + 1, y) : 0;
          do begin
            pix.ready = ($urandom_range(99, 0) >= out_stall);
            taken = pix.valid && pix.ready;
            if (taken) begin
              if (beats_received == 0) first_cycle = cycle;
              beats_received++;
              last_cycle = cycle;
              if (int'(pix.comp) != c || pix.pair != pair || $signed(
                      pix.data[0]
                  ) != e0 || (pair && $signed(
                      pix.data[1]
                  ) != e1) || pix.row_end != (right == 33'(tile.tx1)) ||
                      pix.comp_end != (right == 33'(tile.tx1) && y == tile.ty1 - 1)) begin
                $display("tile x %0d..%0d y %0d..%0d mct %0d prec %p signed %p irr %p", tile.tx0,
                         tile.tx1, tile.ty0, tile.ty1, tile.mct, tile.precision, tile.is_signed,
                         tile.irreversible);
                finish_fail($sformatf(
                            "c%0d x %0d y %0d: got c%0d pair %0d %0d %0d end %0d/%0d, expected %0d %0d",
                            c,
                            x,
                            y,
                            pix.comp,
                            pix.pair,
                            $signed(
                                pix.data[0]
                            ),
                            $signed(
                                pix.data[1]
                            ),
                            pix.row_end,
                            pix.comp_end,
                            e0,
                            e1
                            ));
              end
            end
            @(negedge clk);
          end while (!taken && !abort);
          if (abort) begin
            pix.ready = 1'b0;
            checking  = 1'b0;
            return;
          end
          x = 32'(right);
        end
      end
    end
    pix.ready = 1'b0;
    checking  = 1'b0;
  endtask

  task automatic run_tile();
    beats_received = 0;
    fork
      give_job();
      check_tile();
    join
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    flush = 1'b0;
    job.valid = 1'b0;
    pix.ready = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    // ready outputs follow rst_n and flush combinationally, so let them settle
    #1;
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_random(int tiles, int max_width, int max_height);
    for (int t = 0; t < tiles; t++) begin
      random_tile(max_width, max_height);
      run_tile();
    end
  endtask

  // With no stalls a non-MCT 1,024-wide component must stream at close to two
  // samples a clock once the first data has arrived.
  task automatic test_perf();
    real rate;
    ar_stall  = 0;
    r_stall   = 0;
    out_stall = 0;
    for (int mct = 0; mct < 2; mct++) begin
      random_tile(1, 1);
      tile.tx1   = tile.tx0 + 1024;
      tile.ty1   = tile.ty0 + 16;
      tile.ncomp = 3;
      tile.mct   = mct;
      run_tile();
      rate = real'(1024 * 16 * 3) / real'(last_cycle - first_cycle);
      $display("perf: mct %0d, %0.3f samples a clock after the first beat", mct, rate);
      if (rate < 1.9) finish_fail($sformatf("throughput %0.3f samples a clock", rate));
    end
  endtask

  // A flush or a reset in the middle of a tile, then clean tiles. After a
  // reset the next job is offered in the first clock out of reset.
  task automatic test_abort(bit use_reset);
    for (int t = 0; t < 4; t++) begin
      random_tile(300, 8);
      abort = 1'b0;
      beats_received = 0;
      fork
        give_job();
        check_tile();
      join_none
      repeat ($urandom_range(600, 50)) @(negedge clk);
      abort = 1'b1;
      wait (!checking && !job.valid);
      abort = 1'b0;
      if (use_reset) begin
        rst_n = 1'b0;
        repeat ($urandom_range(3, 1)) @(negedge clk);
        rst_n = 1'b1;
        #1;
      end else begin
        flush = 1'b1;
        @(negedge clk);
        flush = 1'b0;
        #1;
      end
      test_random(2, 64, 6);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("ar_stall=%d", ar_stall)) ar_stall = 30;
    if (!$value$plusargs("r_stall=%d", r_stall)) r_stall = 20;
    if (!$value$plusargs("out_stall=%d", out_stall)) out_stall = 30;
    if (!$value$plusargs("error_rate=%d", error_rate)) error_rate = 0;
    if (!$value$plusargs("top=%d", grid_top)) grid_top = 0;
    process::self().srandom(seed);
    memory_key = $urandom();
    abort = 1'b0;
    checking = 1'b0;
    job.tok = '0;
    job.layout = '0;
    reset_dut();

    case (test_name)
      "random": test_random(300, 64, 24);
      "wide":   test_random(4, 1024, 4);
      "perf":   test_perf();
      "flush":  test_abort(1'b0);
      "reset":  test_abort(1'b1);
      default:  finish_fail({"unknown test ", test_name});
    endcase

    repeat (10) @(negedge clk);
    $display("TEST PASSED: %0d bursts", bursts_seen);
    $finish;
  end

endmodule
