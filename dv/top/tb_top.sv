// =============================================================================
// tb_top.sv
// Top-level testbench of the encoder
// =============================================================================

module tb_top #(
    parameter int NUM_CODERS  = 16,
    parameter int CB_MAX_LOG2 = 6,
    parameter int LEVELS_MAX  = 5
);

  timeunit 1ns; timeprecision 1ps;

  import hd_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock and buses
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;

  // 64 MHz
  always #7.8125 clk = ~clk;

  hd_tb_apb_if apb (.clk(clk));
  hd_tb_axi_if a_bus (
      .clk  (clk),
      .rst_n(apb.rst_n)
  );
  hd_tb_axi_if b_bus (
      .clk  (clk),
      .rst_n(apb.rst_n)
  );

  // ---------------------------------------------------------------------------
  // Encoder
  // ---------------------------------------------------------------------------

  hd_top #(
      .NUM_CODERS (NUM_CODERS),
      .CB_MAX_LOG2(CB_MAX_LOG2),
      .LEVELS_MAX (LEVELS_MAX)
  ) dut (
      .clk    (clk),
      .rst_n  (apb.rst_n),
      .psel   (apb.psel),
      .penable(apb.penable),
      .pwrite (apb.pwrite),
      .paddr  (apb.paddr),
      .pwdata (apb.pwdata),
      .pstrb  (apb.pstrb),
      .pprot  (apb.pprot),
      .pready (apb.pready),
      .prdata (apb.prdata),
      .pslverr(apb.pslverr),
      .irq    (apb.irq),

      // port A
      .a_awid   (a_bus.awid),
      .a_awaddr (a_bus.awaddr),
      .a_awlen  (a_bus.awlen),
      .a_awsize (a_bus.awsize),
      .a_awburst(a_bus.awburst),
      .a_awlock (a_bus.awlock),
      .a_awcache(a_bus.awcache),
      .a_awprot (a_bus.awprot),
      .a_awqos  (a_bus.awqos),
      .a_awvalid(a_bus.awvalid),
      .a_awready(a_bus.awready),
      .a_wdata  (a_bus.wdata),
      .a_wstrb  (a_bus.wstrb),
      .a_wlast  (a_bus.wlast),
      .a_wvalid (a_bus.wvalid),
      .a_wready (a_bus.wready),
      .a_bid    (a_bus.bid),
      .a_bresp  (a_bus.bresp),
      .a_bvalid (a_bus.bvalid),
      .a_bready (a_bus.bready),
      .a_arid   (a_bus.arid),
      .a_araddr (a_bus.araddr),
      .a_arlen  (a_bus.arlen),
      .a_arsize (a_bus.arsize),
      .a_arburst(a_bus.arburst),
      .a_arlock (a_bus.arlock),
      .a_arcache(a_bus.arcache),
      .a_arprot (a_bus.arprot),
      .a_arqos  (a_bus.arqos),
      .a_arvalid(a_bus.arvalid),
      .a_arready(a_bus.arready),
      .a_rid    (a_bus.rid),
      .a_rdata  (a_bus.rdata),
      .a_rresp  (a_bus.rresp),
      .a_rlast  (a_bus.rlast),
      .a_rvalid (a_bus.rvalid),
      .a_rready (a_bus.rready),

      // port B
      .b_awid   (b_bus.awid),
      .b_awaddr (b_bus.awaddr),
      .b_awlen  (b_bus.awlen),
      .b_awsize (b_bus.awsize),
      .b_awburst(b_bus.awburst),
      .b_awlock (b_bus.awlock),
      .b_awcache(b_bus.awcache),
      .b_awprot (b_bus.awprot),
      .b_awqos  (b_bus.awqos),
      .b_awvalid(b_bus.awvalid),
      .b_awready(b_bus.awready),
      .b_wdata  (b_bus.wdata),
      .b_wstrb  (b_bus.wstrb),
      .b_wlast  (b_bus.wlast),
      .b_wvalid (b_bus.wvalid),
      .b_wready (b_bus.wready),
      .b_bid    (b_bus.bid),
      .b_bresp  (b_bus.bresp),
      .b_bvalid (b_bus.bvalid),
      .b_bready (b_bus.bready),
      .b_arid   (b_bus.arid),
      .b_araddr (b_bus.araddr),
      .b_arlen  (b_bus.arlen),
      .b_arsize (b_bus.arsize),
      .b_arburst(b_bus.arburst),
      .b_arlock (b_bus.arlock),
      .b_arcache(b_bus.arcache),
      .b_arprot (b_bus.arprot),
      .b_arqos  (b_bus.arqos),
      .b_arvalid(b_bus.arvalid),
      .b_arready(b_bus.arready),
      .b_rid    (b_bus.rid),
      .b_rdata  (b_bus.rdata),
      .b_rresp  (b_bus.rresp),
      .b_rlast  (b_bus.rlast),
      .b_rvalid (b_bus.rvalid),
      .b_rready (b_bus.rready)
  );

  // ---------------------------------------------------------------------------
  // Protocol assertions
  // ---------------------------------------------------------------------------

  hd_tb_axi_chk #(.PORT("a")) a_chk (.bus(a_bus));
  hd_tb_axi_chk #(.PORT("b")) b_chk (.bus(b_bus));

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  hd_tb_env       env;
  hd_tb_tests_err tests;
  int             seed;
  string          name;
  longint         max_cycles;
  int             cpu_seconds;
  string          work_dir;

  import "DPI-C" function void hd_tb_cpu_limit(int seconds);

  initial begin
    seed = 1;
    name = "regs";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", name));

    // the performance run needs far more than a regular test
    cpu_seconds = (name.substr(0, 3) == "perf") ? 3600 : 120;
    void'($value$plusargs("cpu_limit=%d", cpu_seconds));
    hd_tb_cpu_limit(cpu_seconds);
    if ($test$plusargs("verbose")) hd_tb_report::verbose = 1;
    $display("test %s seed %0d", name, seed);

    env = new(apb, a_bus, b_bus, seed);

    // Codestreams and decoded images go to a folder of this run's own, so
    // tests running side by side never share a file.
    work_dir = $sformatf("build/tb_top/%s_s%0d", name, seed);
    if (NUM_CODERS != 16 || CB_MAX_LOG2 != 6 || LEVELS_MAX != 5)
      work_dir = $sformatf("%s_c%0d_b%0d_l%0d", work_dir, NUM_CODERS, CB_MAX_LOG2, LEVELS_MAX);
    void'($value$plusargs("work_dir=%s", work_dir));
    void'($system({"mkdir -p ", work_dir}));
    env.scoreboard.work_dir = work_dir;
    if ($value$plusargs("max_cycles=%d", max_cycles)) begin
      env.max_cycles       = max_cycles;
      env.max_cycles_given = 1;
    end
    tests = new(env, seed);
    env.start();
    tests.run(name);
    $finish;
  end

endmodule
