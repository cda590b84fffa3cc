// =============================================================================
// tb_dwt.sv
// Unit testbench of the wavelet transform
// =============================================================================

module tb_dwt;

  import hd_pkg::*;
  import tb_dwt_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;

  always #5 clk = !clk;

  hd_job_if job ();
  hd_pix_if pix ();
  hd_coef_if coef ();

  hd_dwt dut (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(flush),
      .job  (job),
      .pix  (pix),
      .coef (coef)
  );

  // ---------------------------------------------------------------------------
  // Test settings
  // ---------------------------------------------------------------------------

  string    test_name;
  int       seed;
  int       in_stall;
  int       out_stall;
  int       irreversible_rate;
  int       grid_top;
  longint   cycle;
  longint   watchdog;
  dwt_tile  tile;
  dwt_model model;
  int       beats_in;
  int       beats_out;
  bit       sending;
  bit       receiving;
  bit       abort;
  longint   first_in_cycle;
  longint   last_out_cycle;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void finish_fail(string why);
    $display("TEST FAILED: %s", why);
    $fatal(1, why);
  endfunction

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      if (cycle > watchdog) finish_fail($sformatf("watchdog after %0d cycles", cycle));
    end
  end

  // ---------------------------------------------------------------------------
  // Pixel driver
  // ---------------------------------------------------------------------------

  task automatic send_tile();
    sending = 1'b1;
    for (int c = 0; c < tile.ncomp; c++) begin
      for (int y = 0; y < tile.height(); y++) begin
        longint x;
        x = tile.tx0;
        while (x < tile.tx1) begin
          longint right;
          bit     taken;
          int     column;
          int     left_value;
          int     right_value;
          right = (x | 1) + 1;
          if (right > tile.tx1) right = tile.tx1;
          column = int'(x - tile.tx0);
          left_value = tile.samples[c][y][column];
          right_value = (right - x == 2) ? tile.samples[c][y][column+1] : 32'hdead;
          while ($urandom_range(99, 0) < in_stall && !abort) @(negedge clk);
          pix.valid = 1'b1;
          pix.comp = COMP_W'(c);
          pix.pair = (right - x == 2);
          pix.data[0] = left_value;
          pix.data[1] = right_value;
          pix.row_end = (right == tile.tx1);
          pix.comp_end = (right == tile.tx1) && (y == tile.height() - 1);
          do begin
            taken = pix.ready;
            @(negedge clk);
          end while (!taken && !abort);
          if (abort) begin
            pix.valid = 1'b0;
            sending   = 1'b0;
            return;
          end
          if (beats_in == 0) first_in_cycle = cycle;
          beats_in++;
          pix.valid = 1'b0;
          x = right;
        end
      end
    end
    sending = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Coefficient monitor
  // ---------------------------------------------------------------------------

  task automatic receive_tile();
    int comps_done;
    comps_done = 0;
    receiving  = 1'b1;
    while (comps_done < tile.ncomp && !abort) begin
      bit taken;
      bit last;
      int comp;
      coef.ready = ($urandom_range(99, 0) >= out_stall);
      taken = coef.valid && coef.ready;
      last = coef.comp_end;
      comp = int'(coef.comp);
      if (taken) begin
        model.check_beat(int'(coef.comp), int'(coef.res), int'(coef.band), int'(coef.row),
                         int'(coef.col), coef.pair, $signed(coef.data[0]), $signed(coef.data[1]),
                         coef.row_end, coef.comp_end);
      end
      @(negedge clk);
      if (taken) begin
        beats_out++;
        last_out_cycle = cycle;
        if (last) begin
          if (comp != comps_done) finish_fail("components out of order");
          comps_done++;
        end
      end
    end
    coef.ready = 1'b0;
    receiving  = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Tile sequences
  // ---------------------------------------------------------------------------

  task automatic give_job();
    bit taken;
    job.job = '0;
    job.job.tx0 = 32'(tile.tx0);
    job.job.ty0 = 32'(tile.ty0);
    job.job.tx1 = 32'(tile.tx1);
    job.job.ty1 = 32'(tile.ty1);
    job.job.ncomp = 3'(tile.ncomp);
    for (int c = 0; c < 4; c++) begin
      job.job.comp[c].levels = 3'(tile.levels[c]);
      job.job.comp[c].irreversible = tile.irreversible[c];
    end
    job.valid = 1'b1;
    do begin
      taken = job.ready;
      @(negedge clk);
    end while (!taken);
    job.valid = 1'b0;
  endtask

  task automatic run_tile();
    model.build(tile);
    beats_in  = 0;
    beats_out = 0;
    give_job();
    fork
      send_tile();
      receive_tile();
    join
    if (model.errors != 0) begin
      $display("tile x %0d..%0d y %0d..%0d, %0d components, levels %p", tile.tx0, tile.tx1,
               tile.ty0, tile.ty1, tile.ncomp, tile.levels);
      finish_fail($sformatf("%0d mismatches", model.errors));
    end
    if (model.expected.size() != 0) begin
      finish_fail($sformatf("%0d coefficients never sent", model.expected.size()));
    end
  endtask

  function automatic void random_tile(int max_side, int max_levels);
    longint span;
    longint side;
    tile = new();
    span = (longint'(1) << $urandom_range(31, 0));
    tile.tx0 = longint'($urandom_range(32'(span - 1), 0));
    tile.ty0 = longint'($urandom_range(32'(span - 1), 0));
    tile.tx1 = tile.tx0 + longint'($urandom_range(max_side, 1));
    tile.ty1 = tile.ty0 + longint'($urandom_range(max_side, 1));
    // tiles ending in the last columns or rows of the grid
    if (grid_top[0]) begin
      side     = tile.tx1 - tile.tx0;
      tile.tx1 = 32'hFFFF_FFFF - longint'($urandom_range(3, 0));
      tile.tx0 = tile.tx1 - side;
    end
    if (grid_top[1]) begin
      side     = tile.ty1 - tile.ty0;
      tile.ty1 = 32'hFFFF_FFFF - longint'($urandom_range(3, 0));
      tile.ty0 = tile.ty1 - side;
    end
    tile.ncomp = $urandom_range(4, 1);
    for (int c = 0; c < 4; c++) begin
      tile.levels[c] = $urandom_range(max_levels, 0);
      tile.irreversible[c] = (irreversible_rate > $urandom_range(99, 0));
    end
    tile.fill($urandom_range(1, 0) ? 2048 : 131072);
  endfunction

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    flush = 1'b0;
    job.valid = 1'b0;
    pix.valid = 1'b0;
    coef.ready = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    // ready outputs follow rst_n and flush combinationally, so let them settle
    #1;
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Design review R1: [[0, 1], [0, 0]] at one level must give LL 1, HL 1,
  // LH 0 and HH -1 when columns are lifted before rows.
  task automatic test_r1();
    tile = new();
    tile.tx0 = 0;
    tile.ty0 = 0;
    tile.tx1 = 2;
    tile.ty1 = 2;
    tile.ncomp = 1;
    tile.levels = '{1, 0, 0, 0};
    tile.fill(0);
    tile.samples[0][0][1] = 1;
    model.build(tile);
    if (model.expected[dwt_model::coef_key(
            0, 0, 0, 0, 0
        )] != 1 || model.expected[dwt_model::coef_key(
            0, 1, 1, 0, 0
        )] != 1 || model.expected[dwt_model::coef_key(
            0, 1, 2, 0, 0
        )] != 0 || model.expected[dwt_model::coef_key(
            0, 1, 3, 0, 0
        )] != -1) begin
      finish_fail("model disagrees with the R1 case");
    end
    run_tile();
  endtask

  task automatic test_small();
    for (int w = 1; w <= 8; w++) begin
      for (int h = 1; h <= 8; h++) begin
        for (int origin = 0; origin < 4; origin++) begin
          tile = new();
          tile.tx0 = 6 + (origin & 1) + 8 * $urandom_range(3, 0);
          tile.ty0 = 10 + (origin >> 1) + 8 * $urandom_range(3, 0);
          tile.tx1 = tile.tx0 + w;
          tile.ty1 = tile.ty0 + h;
          tile.ncomp = 4;
          tile.levels = '{0, 1, 2, 3};
          if (origin[0]) tile.levels = '{4, 5, 3, 2};
          for (int c = 0; c < 4; c++) tile.irreversible[c] = (c + origin) % 3 == 0;
          tile.fill(4096);
          run_tile();
        end
      end
    end
  endtask

  task automatic test_random(int tiles, int max_side);
    for (int t = 0; t < tiles; t++) begin
      random_tile(max_side, 5);
      run_tile();
    end
  endtask

  task automatic test_wide(int tiles);
    for (int t = 0; t < tiles; t++) begin
      tile = new();
      tile.tx0 = $urandom_range(4095, 0);
      tile.ty0 = $urandom_range(4095, 0);
      tile.tx1 = tile.tx0 + 1024;
      tile.ty1 = tile.ty0 + $urandom_range(6, 1);
      tile.ncomp = 2;
      tile.levels = '{5, $urandom_range(5, 0), 0, 0};
      tile.irreversible = '{0, t % 2, 0, 0};
      tile.fill(32768);
      run_tile();
    end
  endtask

  // With no stalls a shared engine at two samples a clock needs the tile's
  // samples over all levels / 2 cycles; the check allows 5% above that.
  task automatic test_perf();
    longint samples;
    longint cycles;
    longint x0, y0, x1, y1;
    real rate;
    tile = new();
    tile.tx0 = 0;
    tile.ty0 = 0;
    tile.tx1 = 256;
    tile.ty1 = 256;
    tile.ncomp = 1;
    tile.levels = '{5, 0, 0, 0};
    tile.irreversible[0] = (irreversible_rate != 0);
    tile.fill(2048);
    in_stall  = 0;
    out_stall = 0;
    run_tile();
    samples = 0;
    x0 = 0;
    y0 = 0;
    x1 = 256;
    y1 = 256;
    for (int l = 0; l < 5; l++) begin
      samples += (x1 - x0) * (y1 - y0);
      x1 = (x1 + 1) / 2;
      y1 = (y1 + 1) / 2;
    end
    cycles = last_out_cycle - first_in_cycle;
    rate   = real'(256 * 256) / real'(cycles);
    $display("perf: %0d cycles for %0d samples over all levels, %0.3f input samples a clock",
             cycles, samples, rate);
    if (real'(cycles) > 1.05 * real'(samples) / 2.0 + 200.0) begin
      finish_fail($sformatf("throughput: %0d cycles against %0d samples", cycles, samples));
    end
  endtask

  // A flush or a reset in the middle of a tile, then clean tiles. After a
  // reset the next job is offered in the first clock out of reset.
  task automatic test_abort(bit use_reset);
    for (int round = 0; round < 4; round++) begin
      random_tile(48, 5);
      model.build(tile);
      give_job();
      abort = 1'b0;
      fork
        send_tile();
        receive_tile();
      join_none
      repeat ($urandom_range(400, 20)) @(negedge clk);
      abort = 1'b1;
      wait (!sending && !receiving);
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
      test_random(2, 40);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("in_stall=%d", in_stall)) in_stall = 30;
    if (!$value$plusargs("out_stall=%d", out_stall)) out_stall = 30;
    if (!$value$plusargs("irreversible=%d", irreversible_rate)) irreversible_rate = 0;
    if (!$value$plusargs("top=%d", grid_top)) grid_top = 0;
    process::self().srandom(seed);
    watchdog = 4_000_000;
    model = new();
    abort = 1'b0;
    job.job = '0;
    job.tok = '0;
    job.layout = '0;
    pix.data = '0;
    reset_dut();

    case (test_name)
      "r1":     test_r1();
      "small":  test_small();
      "random": test_random(300, 64);
      "wide":   test_wide(6);
      "perf":   test_perf();
      "flush":  test_abort(1'b0);
      "reset":  test_abort(1'b1);
      default:  finish_fail({"unknown test ", test_name});
    endcase

    repeat (10) @(posedge clk);
    $display("TEST PASSED");
    $finish;
  end

endmodule
