// =============================================================================
// tb_rdhull.sv
// Hull and pass table testbench against the reference model
// =============================================================================

module tb_rdhull;

  import hd_pkg::*;
  import hd_mq_pkg::*;
  import hd_model_pkg::hd_model_block;
  import hd_model_pkg::hd_model_coder;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  int unsigned     seed = 1;
  int              blocks = 200;
  int              gap_pct = 30;
  int              stall_pct = 30;
  int unsigned     rng_state;
  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;
  int              hull_total = 0;
  int              pass_total = 0;

  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  logic            flush = 1'b0;

  always #5 clk = !clk;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic                         ready;
  logic                         start;
  logic           [BLOCK_W-1:0] index;
  logic signed    [ LOGW_W-1:0] log_weight;
  logic                         zero_planes_valid;
  logic           [PLANE_W-1:0] zero_planes;
  logic                         dist_valid;
  logic                         dist_ready;
  hd_dist_t                     dist_data;
  logic                         len_valid;
  logic                         len_ready;
  hd_mq_len_t                   len_data;
  logic                         table_valid;
  logic                         table_ready;
  hd_table_line_t               table_line;
  logic           [ PASS_W-1:0] passes;
  logic           [  LEN_W-1:0] length;
  logic                         overflow;

  hd_rdhull u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .ready            (ready),
      .start            (start),
      .index            (index),
      .log_weight       (log_weight),
      .zero_planes_valid(zero_planes_valid),
      .zero_planes      (zero_planes),
      .dist_valid       (dist_valid),
      .dist_ready       (dist_ready),
      .dist_data        (dist_data),
      .len_valid        (len_valid),
      .len_ready        (len_ready),
      .len              (len_data),
      .table_valid      (table_valid),
      .table_ready      (table_ready),
      .table_line       (table_line),
      .passes           (passes),
      .length           (length),
      .overflow         (overflow)
  );

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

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

  // Reports and lengths of every pass of one block, dropped ones included
  class pass_stream;
    int sums   [$];
    int planes [$];
    int lengths[$];
    bit terms  [$];
  endclass

  // Pass stream of one block, shaped like a real plane sequence
  function automatic pass_stream make_block(output int kept, output bit stopped, output int total);
    pass_stream          stream = new();
    int                  plane;
    int                  length = 0;
    int                  count;
    logic        [127:0] acc = '0;
    count   = (rnd(8) == 0) ? 0 : 1 + rnd(PASSES_MAX);
    plane   = 1 + rnd(30);
    kept    = count;
    stopped = (rnd(6) == 0);
    if (stopped) begin
      kept = rnd(count + 1);
    end
    for (int p = 0; p < count; p++) begin
      int kind = (p == 0) ? 2 : (p - 1) % 3;
      int q;
      int sum;
      if (kind == 0 && p > 0) begin
        plane = (plane > 0) ? plane - 1 : 0;
      end
      q = plane;
      case (rnd(
          6
      ))
        0: sum = 0;
        1: sum = int'(rnd(200));
        2: sum = int'(rnd(1 << 27));
        default: sum = int'(rnd(1 << 20));
      endcase
      // refinement sums may be negative, but never below what was gained
      if (kind == 1 && rnd(3) == 0) begin
        sum = -int'(rnd(1 << 18));
        if ((acc + (signed'(128'(sum)) << (2 * q))) > acc) begin
          sum = 0;
        end
      end
      acc = acc + (signed'(128'(sum)) << (2 * q));
      if (rnd(4) != 0) begin
        length += rnd(200);
      end
      stream.sums.push_back(sum);
      stream.planes.push_back(q);
      stream.lengths.push_back(length);
      stream.terms.push_back(rnd(5) == 0 || p == count - 1);
    end
    total = (kept == 0) ? 0 : stream.lengths[kept-1];
    return stream;
  endfunction

  // ---------------------------------------------------------------------------
  // Block loop
  // ---------------------------------------------------------------------------

  hd_model_coder coder;
  pass_stream    stream;
  hd_model_block expected;
  byte unsigned  table_bytes[$];
  int            kept;
  bit          stopped;
  int          total;
  int          number;
  int          lines;
  bit          block_active = 0;
  bit          block_done = 0;
  int          sent_dist = 0;
  int          sent_len = 0;
  int          line = 0;

  // The kept passes go through the hull of the reference model, and the pass
  // table it writes is the expected table
  function automatic void prepare_block();
    stream                 = make_block(kept, stopped, total);
    expected               = new();
    expected.index         = int'(BLOCK_W'(number));
    expected.zero_planes   = number % 40;
    expected.passes        = kept;
    expected.area_overflow = stopped;
    expected.pass_sums     = new[kept];
    expected.plane_q       = new[kept];
    expected.length        = new[kept];
    expected.term          = new[kept];
    for (int p = 0; p < kept; p++) begin
      expected.pass_sums[p] = stream.sums[p];
      expected.plane_q[p]   = stream.planes[p];
      expected.length[p]    = stream.lengths[p];
      expected.term[p]      = stream.terms[p] || (stopped && p == kept - 1);
    end
    expected.log_weight = int'(rnd(6000)) - 2000;
    coder.rate_points(expected);
    expected.pass_table(table_bytes);
    lines     = 1 + (kept + 1) / 2;
    sent_dist = 0;
    sent_len  = 0;
    line      = 0;
  endfunction

  function automatic hd_dist_t make_dist(int pass);
    hd_dist_t report;
    report       = '0;
    report.pass  = PASS_W'(pass);
    report.scale = 7'(stream.planes[pass]);
    report.sum   = DIST_W'(stream.sums[pass]);
    return report;
  endfunction

  // distortion and length streams, one entry per pass including dropped ones
  always @(posedge clk) begin
    int next_dist;
    int next_len;
    if (!block_active) begin
      dist_valid <= 1'b0;
      len_valid  <= 1'b0;
    end else begin
      next_dist = sent_dist + ((dist_valid && dist_ready) ? 1 : 0);
      next_len  = sent_len + ((len_valid && len_ready) ? 1 : 0);
      sent_dist <= next_dist;
      sent_len  <= next_len;
      if (!dist_valid || dist_ready) begin
        if (next_dist < stream.sums.size() && rnd(100) >= gap_pct) begin
          dist_valid <= 1'b1;
          dist_data  <= make_dist(next_dist);
        end else begin
          dist_valid <= 1'b0;
        end
      end
      if (!len_valid || len_ready) begin
        if (next_len <= stream.sums.size() && rnd(100) >= gap_pct) begin
          len_valid <= 1'b1;
          len_data  <= '0;
          if (next_len == stream.sums.size()) begin
            len_data.last        <= 1'b1;
            len_data.overflow    <= stopped;
            len_data.passes      <= PASS_W'(kept);
            len_data.pass.length <= LEN_W'(total);
          end else begin
            len_data.pass.pass   <= PASS_W'(next_len);
            len_data.dropped     <= (next_len >= kept);
            len_data.pass.length <= LEN_W'(stream.lengths[next_len]);
            len_data.pass.term   <= stream.terms[next_len] || (stopped && next_len == kept - 1);
          end
        end else begin
          len_valid <= 1'b0;
        end
      end
    end
  end

  // table lines
  always @(posedge clk) begin
    logic [127:0] expected_line;
    logic [ 15:0] expected_strb;
    table_ready <= rnd(100) >= stall_pct;
    if (rst_n && table_valid && table_ready) begin
      if (!block_active) begin
        fail("table line outside a block");
      end
      expected_strb = '1;
      for (int i = 0; i < 16; i++) expected_line[8*i+:8] = table_bytes[16*line+i];
      if (line != 0) begin
        for (int half = 0; half < 2; half++) begin
          if (2 * (line - 1) + half >= kept) expected_strb[8*half+:8] = '0;
        end
      end
      if ((table_line.data & strb_mask(
              table_line.strb
          )) !== expected_line || table_line.strb !== expected_strb ||
              table_line.last !== (line == lines - 1)) begin
        fail($sformatf(
             "block %0d line %0d: got %032h strb %04h last %0d, expected %032h strb %04h",
             number,
             line,
             table_line.data,
             table_line.strb,
             table_line.last,
             expected_line,
             expected_strb
             ));
      end
      if (line == lines - 1) begin
        if (passes != PASS_W'(kept) || length != LEN_W'(total) || overflow != stopped) begin
          fail($sformatf("block %0d totals", number));
        end
        block_done <= 1'b1;
      end
      line          <= line + 1;
      last_progress <= cycle;
    end
  end

  task automatic run_block(int block_number);
    @(negedge clk);
    while (!ready) begin
      @(negedge clk);
    end
    number = block_number;
    prepare_block();
    index      = BLOCK_W'(number);
    log_weight = LOGW_W'(expected.log_weight);
    start      = 1'b1;
    @(negedge clk);
    start             = 1'b0;
    zero_planes_valid = 1'b1;
    zero_planes       = PLANE_W'(number % 40);
    @(negedge clk);
    zero_planes_valid = 1'b0;
    block_active      = 1'b1;
    wait (block_done);
    @(negedge clk);
    if (sent_dist != stream.sums.size() || sent_len != stream.sums.size() + 1) begin
      fail($sformatf(
           "block %0d: %0d/%0d reports and %0d/%0d lengths taken",
           number,
           sent_dist,
           stream.sums.size(),
           sent_len,
           stream.sums.size() + 1
           ));
    end
    block_active = 1'b0;
    block_done   = 1'b0;
    hull_total += expected.hull_points;
    pass_total += kept;
  endtask

  function automatic logic [127:0] strb_mask(logic [15:0] strb);
    logic [127:0] mask;
    for (int i = 0; i < 16; i++) begin
      mask[8*i+:8] = {8{strb[i]}};
    end
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // Run control
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - last_progress > 100000) begin
      fail("watchdog: no table line");
    end
  end

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("blocks=%d", blocks));
    void'($value$plusargs("gap=%d", gap_pct));
    void'($value$plusargs("stall=%d", stall_pct));
    rng_state = seed * 32'h9e3779b9 + 32'h7654321;
    coder = new();
    if (rng_state == 0) begin
      rng_state = 1;
    end
    start             = 1'b0;
    zero_planes_valid = 1'b0;
    dist_valid        = 1'b0;
    len_valid         = 1'b0;
    table_ready       = 1'b0;
    index             = '0;
    log_weight        = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    for (int n = 0; n < blocks; n++) begin
      run_block(n);
    end
    $display("rdhull: seed %0d, %0d blocks, %0d passes, %0d hull points", seed, blocks, pass_total,
             hull_total);
    $display("TEST PASSED");
    $finish;
  end

endmodule
