// =============================================================================
// tb_mq.sv
// MQ coder testbench against the reference model
// =============================================================================

module tb_mq;

  import hd_pkg::*;
  import hd_mq_pkg::*;
  import hd_model_pkg::hd_model_mq;
  import hd_model_pkg::hd_model_block;
  import hd_model_pkg::hd_model_coder;
  import hd_model_pkg::sym_t;

  typedef struct {
    bit          last;
    bit          dropped;
    bit          overflow;
    int unsigned pass;
    int unsigned length;
    bit          term;
  } len_item_t;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  int unsigned     seed = 1;
  string           mode = "rand";
  int              blocks = 40;
  int              gap_pct = 20;
  int              stall_pct = 30;
  int unsigned     rng_state;
  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;
  longint unsigned pairs = 0;
  int              carry_blocks = 0;
  int              stopped_blocks = 0;
  int              raw_pairs = 0;
  int              area = 1 << 23;
  bit              pterm = 0;
  int              longest_shift = 0;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------

  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  logic            flush = 1'b0;
  logic            mq_active;
  logic            byte_valid;
  logic            byte_ready;
  hd_mq_byte_t     byte_data;
  logic            len_valid;
  logic            len_ready;
  hd_mq_len_t      len_data;

  hd_sym_if sym ();

  always #5 clk = !clk;

  hd_mq u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .code_area (LEN_W'(area)),
      .pterm     (pterm),
      .sym       (sym),
      .mq_active (mq_active),
      .byte_valid(byte_valid),
      .byte_ready(byte_ready),
      .byte_data (byte_data),
      .len_valid (len_valid),
      .len_ready (len_ready),
      .len_data  (len_data)
  );

  // ---------------------------------------------------------------------------
  // Stimulus and expected results
  // ---------------------------------------------------------------------------

  class block_expect;
    byte unsigned bytes    [$];
    bit           overflow;
  endclass

  hd_sym_t      sym_queue         [$];
  block_expect  block_expected    [$];
  byte unsigned image             [int];
  int           write_pointer = 0;
  int           total_bytes = 0;
  len_item_t    len_expected      [$];
  int           sym_index = 0;
  int           block_index = 0;
  int           len_index = 0;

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

  function automatic hd_sym_t make_sym(hd_sym_op_e op, int cx, bit d, bit term, bit reset);
    hd_sym_t s;
    s          = '0;
    s.op       = op;
    s.cx       = CX_W'(cx);
    s.d        = d;
    s.term     = term;
    s.reset    = reset;
    s.raw_next = 1'b0;
    return s;
  endfunction

  function automatic sym_t model_sym(hd_sym_t s);
    sym_t m;
    m.op       = s.op;
    m.cx       = int'(s.cx);
    m.d        = s.d;
    m.term     = s.term;
    m.reset    = s.reset;
    m.raw_next = s.raw_next;
    return m;
  endfunction

  hd_model_coder coder;

  // One block: symbols into a local queue, coded by the reference model. The
  // tracker follows the context states that the skewed modes draw from.
  function automatic void make_block(string block_mode, ref hd_sym_t syms[$],
                                     ref hd_model_block expected);
    int         passes;
    bit         term_all;
    bit         reset_all;
    int         bias     [19];
    bit         bypass;
    hd_model_mq tracker;
    sym_t       stream   [$];

    tracker = new();
    syms    = {};
    passes = (rnd(10) == 0) ? 0 : 1 + rnd(24);
    if (block_mode == "bypass") begin
      passes = 1 + rnd(40);
    end
    bypass    = (block_mode == "bypass") || (rnd(4) == 0);
    term_all  = (block_mode == "termall") ? 1'b1 : (rnd(4) == 0);
    reset_all = rnd(3) == 0;
    foreach (bias[i]) begin
      case (rnd(
          5
      ))
        0: bias[i] = 2;
        1: bias[i] = 15;
        2: bias[i] = 50;
        3: bias[i] = 85;
        default: bias[i] = 98;
      endcase
    end

    for (int p = 0; p < passes; p++) begin
      int count;
      bit term;
      bit raw;
      bit raw_next;
      raw      = bypass && is_raw_pass(p);
      raw_next = bypass && (p + 1 < passes) && is_raw_pass(p + 1);
      count    = (rnd(6) == 0) ? 0 : rnd(300);
      if (block_mode == "mps" || block_mode == "lps" || block_mode == "deep") begin
        count = 200 + rnd(400);
      end
      for (int k = 0; k < count && raw; k++) begin
        bit d;
        d = (rnd(100) < bias[k%19]);
        syms.push_back(make_sym(SYM_RAW, 0, d, 1'b0, 1'b0));
      end
      for (int k = 0; k < count && !raw; k++) begin
        int cx;
        bit d;
        cx = (block_mode == "deep") ? rnd(2) : rnd(19);
        if (block_mode == "mps") begin
          d = tracker.mps[cx];
        end else if (block_mode == "lps") begin
          d = !tracker.mps[cx];
        end else if (block_mode == "deep") begin
          // long MPS runs reach the small Qe states, then one LPS shifts far
          d = (rnd(3000) == 0) ? !tracker.mps[cx] : tracker.mps[cx];
        end else begin
          d = (rnd(100) < bias[cx]);
        end
        tracker.encode(cx, d);
        syms.push_back(make_sym(SYM_CX, cx, d, 1'b0, 1'b0));
      end
      // bypass ends a segment after the fourth cleanup, each raw
      // refinement pass and each later cleanup pass
      term = term_all || (p == passes - 1) || (raw != raw_next) ||
          (bypass && p >= 9 && (p % 3) == 0);
      if (reset_all) tracker.reset_contexts();
      begin
        hd_sym_t s;
        s          = make_sym(SYM_PASS_END, 0, 1'b0, term, reset_all);
        s.raw_next = raw_next;
        syms.push_back(s);
      end
    end
    syms.push_back(make_sym(SYM_BLOCK_END, 0, 1'b0, 1'b0, 1'b0));

    foreach (syms[i]) stream.push_back(model_sym(syms[i]));
    expected           = new();
    expected.code_area = area;
    expected.style     = pterm ? (1 << STYLE_PTERM) : 0;
    coder.code_stream(expected, stream);
  endfunction

  // Raw significance and refinement passes from the fifth plane on
  function automatic bit is_raw_pass(int p);
    return (p >= 10) && ((p % 3) != 0);
  endfunction

  function automatic void add_block(ref hd_sym_t syms[$], ref hd_model_block expected);
    block_expect expect_block;
    len_item_t   item;
    int          pass_ends;
    pass_ends = 0;
    foreach (syms[i]) begin
      sym_queue.push_back(syms[i]);
      if (syms[i].op == SYM_CX) begin
        pairs++;
      end else if (syms[i].op == SYM_RAW) begin
        raw_pairs++;
      end else if (syms[i].op == SYM_PASS_END) begin
        pass_ends++;
      end
    end
    expect_block          = new();
    expect_block.bytes    = expected.data;
    expect_block.overflow = expected.area_overflow;
    block_expected.push_back(expect_block);
    total_bytes += expected.data.size();

    // one record per pass end, those past an area stop dropped, then the totals
    for (int p = 0; p < pass_ends; p++) begin
      item.last     = 1'b0;
      item.overflow = 1'b0;
      item.pass     = p;
      item.dropped  = (p >= expected.passes);
      item.length   = item.dropped ? 0 : expected.length[p];
      item.term     = item.dropped ? 0 : expected.term[p];
      len_expected.push_back(item);
    end
    item.last     = 1'b1;
    item.dropped  = 1'b0;
    item.overflow = expected.area_overflow;
    item.pass     = expected.passes;
    item.length   = expected.final_length();
    item.term     = 1'b0;
    len_expected.push_back(item);
    if (coder.carry_ff_flushes != 0) begin
      carry_blocks++;
    end
    if (expected.area_overflow) begin
      stopped_blocks++;
    end
    if (coder.mq.longest_shift > longest_shift) begin
      longest_shift = coder.mq.longest_shift;
    end
  endfunction

  function automatic void build_test();
    hd_sym_t       syms [$];
    hd_model_block model;
    for (int n = 0; n < blocks; n++) begin
      if (mode == "carry") begin
        // search for a flush whose carry turns the buffered byte into 0xFF
        int tries = 0;
        do begin
          make_block("rand", syms, model);
          tries++;
          if (tries > 200000) begin
            fail("no block with a carry into 0xFF at termination found");
          end
        end while (coder.carry_ff_flushes == 0);
      end else if (mode == "rawff") begin
        // search for a raw pass that ends on a held 0xFF
        int tries = 0;
        do begin
          make_block("bypass", syms, model);
          tries++;
          if (tries > 200000) begin
            fail("no block with a raw pass ending on 0xFF found");
          end
        end while (coder.raw_ff_ends == 0);
      end else if (mode == "mix") begin
        case (rnd(
            4
        ))
          0: make_block("mps", syms, model);
          1: make_block("lps", syms, model);
          2: make_block("deep", syms, model);
          default: make_block("rand", syms, model);
        endcase
      end else begin
        make_block(mode, syms, model);
      end
      add_block(syms, model);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Driver and sinks
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      sym.valid <= 1'b0;
    end else if (!sym.valid || sym.ready) begin
      if (sym_index < sym_queue.size() && rnd(100) >= gap_pct) begin
        sym.valid <= 1'b1;
        sym.sym   <= sym_queue[sym_index];
        sym_index <= sym_index + 1;
      end else begin
        sym.valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    byte_ready <= rnd(100) >= stall_pct;
    len_ready  <= rnd(100) >= stall_pct;
    if (rst_n && byte_valid && byte_ready) begin
      block_expect expect_block;
      if (block_index >= block_expected.size()) begin
        fail("code stream past the last block");
      end
      expect_block = block_expected[block_index];
      case (byte_data.kind)
        CODE_BYTE: begin
          if (write_pointer >= area) begin
            fail($sformatf(
                 "block %0d: byte written at %0d, outside the area", block_index, write_pointer));
          end
          image[write_pointer] = byte_data.value[7:0];
          write_pointer++;
        end
        CODE_SEEK: begin
          write_pointer = int'(byte_data.value);
        end
        default: begin
          if (byte_data.value[0] != expect_block.overflow) begin
            fail($sformatf("block %0d: overflow flag %0d", block_index, byte_data.value[0]));
          end
          foreach (expect_block.bytes[i]) begin
            if (!image.exists(i) || image[i] != expect_block.bytes[i]) begin
              fail($sformatf(
                   "block %0d byte %0d: got %02h, expected %02h",
                   block_index,
                   i,
                   image.exists(
                       i
                   ) ? image[i] : 0,
                   expect_block.bytes[i]
                   ));
            end
          end
          image.delete();
          write_pointer = 0;
          block_index <= block_index + 1;
        end
      endcase
      last_progress <= cycle;
    end
    if (rst_n && len_valid && len_ready) begin
      len_item_t item;
      if (len_index >= len_expected.size()) begin
        fail("unexpected pass length");
      end
      item = len_expected[len_index];
      if (len_data.last !== item.last || len_data.dropped !== item.dropped ||
          len_data.overflow !== item.overflow ||
          (!item.last && (len_data.pass.pass != item.pass || len_data.pass.term !== item.term)) ||
          (item.last && len_data.passes != item.pass) ||
          len_data.pass.length != item.length) begin
        fail($sformatf(
             "length %0d: got last=%0d drop=%0d ovf=%0d pass=%0d/%0d len=%0d term=%0d, expected last=%0d drop=%0d ovf=%0d pass=%0d len=%0d term=%0d",
             len_index,
             len_data.last,
             len_data.dropped,
             len_data.overflow,
             len_data.pass.pass,
             len_data.passes,
             len_data.pass.length,
             len_data.pass.term,
             item.last,
             item.dropped,
             item.overflow,
             item.pass,
             item.length,
             item.term
             ));
      end
      len_index     <= len_index + 1;
      last_progress <= cycle;
    end
  end

  // ---------------------------------------------------------------------------
  // Run control
  // ---------------------------------------------------------------------------

  longint unsigned active_clocks = 0;
  longint unsigned second_byte_clocks = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (sym.valid && sym.ready) begin
      last_progress <= cycle;
    end
    if (mq_active) begin
      active_clocks <= active_clocks + 1;
    end
    if (u_dut.u_code.cd_step && u_dut.u_code.cd_state == 0 && u_dut.u_code.cd_op == SYM_CX &&
        !u_dut.u_code.shift_done) begin
      second_byte_clocks <= second_byte_clocks + 1;
    end
    if (cycle - last_progress > 200000) begin
      $display("sym %0d/%0d blocks %0d/%0d lens %0d/%0d", sym_index, sym_queue.size(), block_index,
               block_expected.size(), len_index, len_expected.size());
      fail("watchdog: no progress");
    end
  end

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("blocks=%d", blocks));
    void'($value$plusargs("gap=%d", gap_pct));
    void'($value$plusargs("stall=%d", stall_pct));
    void'($value$plusargs("area=%d", area));
    pterm = $test$plusargs("pterm");
    coder = new();
    rng_state = seed * 32'h9e3779b9 + 32'h1234567;
    if (rng_state == 0) begin
      rng_state = 1;
    end
    build_test();
    $display(
        "mq: mode %s seed %0d, %0d blocks, %0d pairs, %0d raw bits, %0d bytes, %0d carry blocks, %0d stopped blocks, longest shift %0d",
        mode, seed, blocks, pairs, raw_pairs, total_bytes, carry_blocks, stopped_blocks,
        longest_shift);

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (block_index == block_expected.size() && len_index == len_expected.size());
    repeat (10) @(posedge clk);
    if (sym_index != sym_queue.size()) begin
      fail("symbols left over");
    end
    $display("mq: %0d pairs in %0d clocks, %0d pairs taken, %0d extra clocks for a second byte",
             pairs, cycle, active_clocks, second_byte_clocks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
