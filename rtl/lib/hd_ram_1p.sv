// =============================================================================
// hd_ram_1p.sv
// One-port synchronous RAM wrapper
// =============================================================================

module hd_ram_1p #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 1024,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic [ WIDTH-1:0] wmask,
    output logic [ WIDTH-1:0] rdata
);

  // Arrays up to FLOP_BITS_MAX stay in flops. HD_MACROS is set by the
  // synthesis scripts only, so simulation always runs the array below.
`ifdef HD_MACROS
  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam bit MAPPED = (WIDTH * DEPTH) > FLOP_BITS_MAX;

`ifdef HD_MEMORY_TABLE
  if (!MAPPED) begin : g_report
    $info("hd_memory %m 1p depth %0d width %0d flops", DEPTH, WIDTH);
  end
`endif
`else
  localparam bit MAPPED = 1'b0;
`endif

  if (!MAPPED) begin : g_model

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= (mem[addr] & ~wmask) | (wdata & wmask);
        end else begin
          rdata <= mem[addr];
        end
      end
    end

  end else begin : g_macro

    hd_ram_1p_macro #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_macro (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .wmask(wmask),
        .rdata(rdata)
    );

  end

endmodule
