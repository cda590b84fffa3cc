// =============================================================================
// tb_bpc.sv
// Bit-plane coder testbench against the serial model
// =============================================================================



module tb_bpc;

  import hd_pkg::*;

  `include "bpc_model.svh"

  localparam int unsigned SMALL_DEPTH = 1;
  localparam int unsigned WATCHDOG = 2_000_000;

  // ---------------------------------------------------------------------------
  // Clock, reset and test options
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  int unsigned seed;
  int unsigned blocks;
  int unsigned ready_pct;
  int unsigned abort_pct;
  logic        flush;
  bit          checking;
  string       mode;
  int unsigned unit_sel;
  int unsigned cb_max;
  longint      cycle;

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Devices: the default build, a one-entry queue and 16x16 code blocks
  // ---------------------------------------------------------------------------

  logic                                   fill_valid;
  logic     [           9:0]              fill_addr;
  logic     [AXI_DATA_W-1:0]              fill_data;
  logic                                   start_valid;
  hd_blk_t                                blk;
  logic                                   dist_ready;

  logic     [           2:0]              dut_idle;
  logic     [           2:0]              dut_start_ready;
  logic     [           2:0]              dut_dist_valid;
  hd_dist_t [           2:0]              dut_dist;
  logic     [           2:0]              dut_zero_valid;
  logic     [           2:0][PLANE_W-1:0] dut_zero;
  logic     [           2:0]              sel;

  hd_sym_if sym_big ();
  hd_sym_if sym_small ();
  hd_sym_if sym_cb4 ();

  assign sel = 3'b001 << unit_sel;

  hd_bpc #(
      .CB_MAX_LOG2(6),
      .QUEUE_DEPTH(8)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .idle             (dut_idle[0]),
      .fill_valid       (fill_valid && sel[0]),
      .fill_addr        (fill_addr),
      .fill_data        (fill_data),
      .start_valid      (start_valid && sel[0]),
      .start_ready      (dut_start_ready[0]),
      .blk              (blk),
      .sym              (sym_big),
      .dist_valid       (dut_dist_valid[0]),
      .dist_ready       (dist_ready && sel[0]),
      .dist_data        (dut_dist[0]),
      .zero_planes_valid(dut_zero_valid[0]),
      .zero_planes      (dut_zero[0])
  );

  hd_bpc #(
      .CB_MAX_LOG2(6),
      .QUEUE_DEPTH(SMALL_DEPTH)
  ) u_small (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .idle             (dut_idle[1]),
      .fill_valid       (fill_valid && sel[1]),
      .fill_addr        (fill_addr),
      .fill_data        (fill_data),
      .start_valid      (start_valid && sel[1]),
      .start_ready      (dut_start_ready[1]),
      .blk              (blk),
      .sym              (sym_small),
      .dist_valid       (dut_dist_valid[1]),
      .dist_ready       (dist_ready && sel[1]),
      .dist_data        (dut_dist[1]),
      .zero_planes_valid(dut_zero_valid[1]),
      .zero_planes      (dut_zero[1])
  );

  hd_bpc #(
      .CB_MAX_LOG2(4),
      .QUEUE_DEPTH(8)
  ) u_cb4 (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .idle             (dut_idle[2]),
      .fill_valid       (fill_valid && sel[2]),
      .fill_addr        (fill_addr),
      .fill_data        (fill_data),
      .start_valid      (start_valid && sel[2]),
      .start_ready      (dut_start_ready[2]),
      .blk              (blk),
      .sym              (sym_cb4),
      .dist_valid       (dut_dist_valid[2]),
      .dist_ready       (dist_ready && sel[2]),
      .dist_data        (dut_dist[2]),
      .zero_planes_valid(dut_zero_valid[2]),
      .zero_planes      (dut_zero[2])
  );

  logic    sym_valid;
  logic    sym_ready;
  hd_sym_t sym_data;

  assign sym_valid = sel[2] ? sym_cb4.valid : sel[1] ? sym_small.valid : sym_big.valid;
  assign sym_data = sel[2] ? sym_cb4.sym : sel[1] ? sym_small.sym : sym_big.sym;
  assign sym_big.ready = sym_ready && sel[0];
  assign sym_small.ready = sym_ready && sel[1];
  assign sym_cb4.ready = sym_ready && sel[2];

  // ---------------------------------------------------------------------------
  // Failure and watchdog
  // ---------------------------------------------------------------------------

  task automatic fail(string why);
    $display("TEST FAILED: %s", why);
    $fatal(1, why);
  endtask

  always @(posedge clk) begin
    if (cycle > longint'(WATCHDOG) * longint'(blocks)) fail("watchdog expired");
  end

  // ---------------------------------------------------------------------------
  // Block generation
  // ---------------------------------------------------------------------------

  bpc_model model;
  int unsigned xcb;
  int unsigned ycb;
  int unsigned narrow_xcb;

  function automatic int unsigned pick_side(int unsigned e);
    int unsigned r;
    r = $urandom_range(0, 9);
    if (r == 0) return 1;
    if (r < 5) return 1 << e;
    return $urandom_range(1, 1 << e);
  endfunction

  function automatic void make_block(string kind);
    int unsigned bright_x;
    int unsigned bright_y;
    int unsigned density;
    xcb = $urandom_range(2, cb_max);
    ycb = $urandom_range(2, cb_max);
    while (xcb + ycb > 12) ycb--;
    if (mode == "bright" || kind == "dense") begin
      xcb = cb_max;
      ycb = cb_max;
    end
    model.width  = pick_side(xcb);
    model.height = pick_side(ycb);
    if (mode == "bright" || kind == "dense") begin
      model.width  = 1 << cb_max;
      model.height = 1 << cb_max;
    end
    // dense blocks of one width and full height
    if (mode == "width") begin
      xcb          = narrow_xcb;
      ycb          = cb_max;
      model.width  = 1 << xcb;
      model.height = 1 << ycb;
    end
    model.band  = hd_band_e'($urandom_range(0, 3));
    model.mb    = $urandom_range(1, 30);
    model.shift = 0;
    model.style = 0;
    if (kind == "roi" || (kind == "rand" && $urandom_range(0, 3) == 0)) begin
      model.shift = $urandom_range(model.mb, 31);
      if (model.mb + model.shift > 50) model.shift = 50 - model.mb;
      if (model.shift < model.mb) model.shift = 0;
    end
    if (kind == "style" || (kind == "rand" && $urandom_range(0, 2) == 0)) begin
      model.style = 6'($urandom_range(0, 63));
    end
    if (kind == "dense" || kind == "width" || mode == "bright") model.mb = 12;
    density  = $urandom_range(0, 4);
    bright_x = $urandom_range(0, model.width - 1);
    bright_y = $urandom_range(0, model.height - 1);
    for (int y = 0; y < 64; y++) begin
      for (int x = 0; x < 64; x++) begin
        bit          [29:0] mag;
        bit                 roi;
        bit                 sign;
        int unsigned        top_bit;
        mag     = 0;
        top_bit = $urandom_range(0, model.mb);
        if (kind == "bright") begin
          mag = (x == bright_x && y == bright_y) ? 30'((1 << model.mb) - 1) : 0;
        end else if (kind == "dense" || kind == "width" || density == 4) begin
          mag = 30'($urandom) & 30'((1 << model.mb) - 1);
        end else if (density == 0) begin
          mag = 0;
        end else if ($urandom_range(0, 7) < density * 2) begin
          mag = 30'($urandom) & 30'((1 << top_bit) - 1);
        end
        if (kind == "rand" && density == 1 && $urandom_range(0, 99) != 0) mag = 0;
        sign = (mag != 0) && $urandom_range(0, 1);
        roi  = (model.shift != 0) && $urandom_range(0, 1);
        if (x >= int'(model.width) || y >= int'(model.height)) begin
          model.coef[y][x] = $urandom;
        end else begin
          model.coef[y][x] = {sign, roi, mag};
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  task automatic fill_block();
    int unsigned beats;
    beats = model.height << (xcb - 2);
    while (!dut_idle[unit_sel]) @(posedge clk);
    for (int unsigned b = 0; b < beats; b++) begin
      int unsigned row;
      int unsigned col;
      while ($urandom_range(
          0, 3
      ) == 0) begin
        fill_valid <= 1'b0;
        @(posedge clk);
      end
      row = b >> (xcb - 2);
      col = (b << 2) & ((1 << xcb) - 1);
      fill_valid <= 1'b1;
      fill_addr  <= 10'(b);
      for (int j = 0; j < 4; j++) begin
        fill_data[32*j+:32] <= model.coef[row][col+j];
      end
      @(posedge clk);
    end
    fill_valid <= 1'b0;
  endtask

  task automatic start_block();
    blk           <= '0;
    blk.band      <= model.band;
    blk.width     <= 7'(model.width);
    blk.height    <= 7'(model.height);
    blk.xcb       <= 3'(xcb);
    blk.mb        <= PLANE_W'(model.mb);
    blk.roi_shift <= 5'(model.shift);
    blk.style     <= model.style;
    start_valid   <= 1'b1;
    @(posedge clk);
    while (!dut_start_ready[unit_sel]) @(posedge clk);
    start_valid <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Checking
  // ---------------------------------------------------------------------------

  int unsigned sym_index;
  int unsigned dist_index;
  bit          zero_seen;
  bit          block_done;
  longint      symbols_total;
  longint      cycles_total;
  longint      width_symbols  [7];
  longint      width_cycles   [7];
  longint      symbols_before;

  always @(posedge clk) begin
    if (rst_n) begin
      sym_ready  <= ($urandom_range(0, 99) < ready_pct);
      dist_ready <= ($urandom_range(0, 3) != 0);
    end else begin
      sym_ready  <= 1'b0;
      dist_ready <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && checking && dut_zero_valid[unit_sel]) begin
      if (zero_seen) fail("second zero bit-plane report in one block");
      if (sym_index != 0) fail("zero bit-planes reported after the first symbol");
      if (dut_zero[unit_sel] != PLANE_W'(model.zero_planes)) begin
        fail($sformatf("zero bit-planes %0d, expected %0d", dut_zero[unit_sel], model.zero_planes));
      end
      zero_seen = 1;
    end
    if (rst_n && checking && sym_valid && sym_ready) begin
      hd_sym_t want;
      hd_sym_t got;
      if (!zero_seen) fail("symbol before the zero bit-plane report");
      if (sym_index >= model.syms.size()) fail("symbol beyond the expected stream");
      want = model.syms[sym_index];
      got  = sym_data;
      if (got.op == SYM_RAW) got.cx = '0;
      if (got != want) begin
        fail($sformatf(
             "symbol %0d: got op %0d cx %0d d %0d term %0d reset %0d raw %0d, expected op %0d cx %0d d %0d term %0d reset %0d raw %0d",
             sym_index,
             got.op,
             got.cx,
             got.d,
             got.term,
             got.reset,
             got.raw_next,
             want.op,
             want.cx,
             want.d,
             want.term,
             want.reset,
             want.raw_next
             ));
      end
      if (got.op == SYM_CX || got.op == SYM_RAW) symbols_total++;
      sym_index++;
      if (got.op == SYM_BLOCK_END) block_done = 1;
    end
    if (rst_n && checking && dut_dist_valid[unit_sel] && dist_ready) begin
      hd_dist_t want;
      if (dist_index >= model.dists.size()) fail("distortion report beyond the pass count");
      want = model.dists[dist_index];
      if (dut_dist[unit_sel] != want) begin
        fail($sformatf(
             "dist_data %0d: got pass %0d kind %0d scale %0d sum %0d, expected pass %0d kind %0d scale %0d sum %0d",
             dist_index,
             dut_dist[unit_sel].pass,
             dut_dist[unit_sel].kind,
             dut_dist[unit_sel].scale,
             $signed(
                 dut_dist[unit_sel].sum
             ),
             want.pass,
             want.kind,
             want.scale,
             $signed(
                 want.sum
             )
             ));
      end
      dist_index++;
    end
  end

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------

  initial begin
    longint start_cycle;
    int unsigned planes_coded;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 20;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("mode=%s", mode)) mode = "rand";
    if (!$value$plusargs("abort=%d", abort_pct)) abort_pct = 0;
    unit_sel = $test$plusargs("tiny") ? 1 : $test$plusargs("cb4") ? 2 : 0;
    cb_max   = (unit_sel == 2) ? 4 : 6;
    void'($urandom(seed));
    model       = new();
    rst_n       = 1'b0;
    fill_valid  = 1'b0;
    flush       = 1'b0;
    checking    = 1'b0;
    start_valid = 1'b0;
    fill_addr   = '0;
    fill_data   = '0;
    blk         = '0;
    cycle       = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned n = 0; n < blocks; n++) begin
      string kind;
      int unsigned pick;
      kind = mode;
      if (mode == "rand") begin
        pick = $urandom_range(0, 7);
        case (pick)
          0: kind = "roi";
          1: kind = "style";
          2: kind = "bright";
          default: kind = "rand";
        endcase
      end
      narrow_xcb = 2 + (n % 5);
      make_block(kind);
      model.run();
      fill_block();
      sym_index  = 0;
      dist_index = 0;
      zero_seen  = 0;
      block_done = 0;
      checking   = 1;
      start_block();
      start_cycle    = cycle;
      symbols_before = symbols_total;
      if (abort_pct != 0 && $urandom_range(0, 99) < abort_pct) begin
        int unsigned wait_cycles;
        wait_cycles = $urandom_range(0, model.syms.size() + 300);
        for (int unsigned w = 0; w < wait_cycles; w++) begin
          if (block_done && dist_index == model.dists.size()) break;
          @(posedge clk);
        end
        if (!(block_done && dist_index == model.dists.size())) begin
          checking = 0;
          // abandon the block by flush or by reset, then fill in the next clock
          if ($urandom_range(0, 1) == 0) begin
            flush <= 1'b1;
            @(posedge clk);
            flush <= 1'b0;
          end else begin
            rst_n <= 1'b0;
            repeat ($urandom_range(1, 3)) @(posedge clk);
            rst_n <= 1'b1;
          end
          $display("block %0d: abandoned after %0d cycles", n, cycle - start_cycle);
          continue;
        end
      end
      while (!(block_done && dist_index == model.dists.size())) @(posedge clk);
      planes_coded = model.top;
      cycles_total += cycle - start_cycle;
      width_symbols[xcb] += symbols_total - symbols_before;
      width_cycles[xcb] += cycle - start_cycle;
      $display(
          "block %0d: %0dx%0d band %0d mb %0d shift %0d style %02h planes %0d symbols %0d cycles %0d",
          n, model.width, model.height, model.band, model.mb, model.shift, model.style,
          planes_coded, model.syms.size(), cycle - start_cycle);
      if (mode == "bright" && planes_coded > 1) begin
        longint per_plane;
        longint bound;
        int unsigned stripes;
        int unsigned groups;
        stripes   = (model.height + 3) / 4;
        groups    = (model.width + 3) / 4;
        per_plane = (cycle - start_cycle - stripes * groups) / planes_coded;
        bound     = stripes * (model.width + 8) + 64;
        $display("bright pixel: %0d cycles a plane, bound %0d", per_plane, bound);
        if (per_plane > bound) fail("single bright pixel exceeds the skipping bound");
      end
    end
    if (mode == "dense") begin
      $display("throughput: %0d symbols in %0d cycles, %0.3f symbols a clock", symbols_total,
               cycles_total, real'(symbols_total) / real'(cycles_total));
    end
    if (mode == "width") begin
      $display("width  symbols    cycles  symbols a clock");
      for (int e = 2; e <= int'(cb_max); e++) begin
        if (width_cycles[e] == 0) fail("no block of this width was coded");
        $display("%5d %8d %9d  %0.3f", 1 << e, width_symbols[e], width_cycles[e],
                 real'(width_symbols[e]) / real'(width_cycles[e]));
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
