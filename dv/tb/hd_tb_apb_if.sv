// =============================================================================
// hd_tb_apb_if.sv
// APB4 bus between testbench and encoder
// =============================================================================

interface hd_tb_apb_if (
    input logic clk
);
  logic        rst_n;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
  logic        irq;

  // Reset is asserted from time zero, because the bound checkers are held off
  // only by rst_n and would otherwise see the random power-up state.
  initial rst_n = 1'b0;

  clocking cb @(posedge clk);
    default input #1step output #0;
    output rst_n;
    output psel;
    output penable;
    output pwrite;
    output paddr;
    output pwdata;
    output pstrb;
    output pprot;
    input pready;
    input prdata;
    input pslverr;
    input irq;
  endclocking

  clocking mon @(posedge clk);
    default input #1step;
    input rst_n;
    input psel;
    input penable;
    input pwrite;
    input paddr;
    input pready;
    input pslverr;
    input irq;
  endclocking
endinterface
