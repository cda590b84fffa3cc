// =============================================================================
// hd_ram_1p.sv
// One-port synchronous RAM wrapper
// =============================================================================

module hd_ram_1p #(
    parameter  int unsigned WIDTH     = 32,
    parameter  int unsigned DEPTH     = 1024,
    // 0 where every write has a full mask, which allows macros without one
    parameter  bit          MASKED    = 1'b1,
    // Deepest macro used, or 0 for any, because shallower macros read
    // sooner. Only the macro choice of synthesis reads it.
    /* verilator lint_off UNUSEDPARAM */
    parameter  int unsigned DEPTH_MAX = 0,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned ADDR_W    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic [ WIDTH-1:0] wmask,
    output logic [ WIDTH-1:0] rdata
);

  // HD_MACROS is set by the synthesis scripts only, so simulation always runs
  // the array below. In synthesis hd_ram_macro_pkg keeps an array in flops
  // where that is smaller than any tiling of macros.
`ifdef HD_MACROS
  localparam hd_ram_macro_pkg::tiling_t TILING = hd_ram_macro_pkg::choose(
      1'b0, MASKED, WIDTH, DEPTH, DEPTH_MAX
  );
  localparam bit MAPPED = !TILING.flops;
`else
  localparam bit MAPPED = 1'b0;
`endif

`ifdef HD_MEMORY_TABLE
  $info("hd_memory %m 1p depth %0d width %0d %s", DEPTH, WIDTH, MAPPED ? "macros" : "flops");
`endif

  // An unmasked wrapper writes whole words in simulation too, as the macros
  // without a bit mask do.
  logic [WIDTH-1:0] write_mask;

  assign write_mask = MASKED ? wmask : '1;

  if (!MAPPED) begin : g_model

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= (mem[addr] & ~write_mask) | (wdata & write_mask);
        end else begin
          rdata <= mem[addr];
        end
      end
    end

  end

`ifdef HD_MACROS
  if (MAPPED) begin : g_macro

    localparam int unsigned MAIN_W = hd_ram_macro_pkg::main_width(1'b0, TILING, WIDTH);

    hd_ram_1p_macro #(
        .WIDTH(MAIN_W),
        .DEPTH(DEPTH),
        .CELL (TILING.main_cell)
    ) u_macro (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata[MAIN_W-1:0]),
        .wmask(write_mask[MAIN_W-1:0]),
        .rdata(rdata[MAIN_W-1:0])
    );

    if (MAIN_W < WIDTH) begin : g_rest
      hd_ram_1p_macro #(
          .WIDTH(WIDTH - MAIN_W),
          .DEPTH(DEPTH),
          .CELL (TILING.rest_cell)
      ) u_macro (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata[WIDTH-1:MAIN_W]),
          .wmask(write_mask[WIDTH-1:MAIN_W]),
          .rdata(rdata[WIDTH-1:MAIN_W])
      );
    end

  end
`endif

endmodule
