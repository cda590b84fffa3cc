// =============================================================================
// hd_ram_2p.sv
// Two-port RAM wrapper, one read and one write
// =============================================================================

module hd_ram_2p #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 1024,
    // 0 where every write has a full mask, which allows macros without one
    parameter  bit          MASKED = 1'b1,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic [ WIDTH-1:0] wr_mask
);

  // HD_MACROS is set by the synthesis scripts only, so simulation always runs
  // the array below. In synthesis hd_ram_macro_pkg keeps an array in flops
  // where that is smaller than any tiling of macros.
`ifdef HD_MACROS
  localparam hd_ram_macro_pkg::tiling_t TILING = hd_ram_macro_pkg::choose(
      1'b1, MASKED, WIDTH, DEPTH
  );
  localparam bit MAPPED = !TILING.flops;
`else
  localparam bit MAPPED = 1'b0;
`endif

`ifdef HD_MEMORY_TABLE
  $info("hd_memory %m 2p depth %0d width %0d %s", DEPTH, WIDTH, MAPPED ? "macros" : "flops");
`endif

  // An unmasked wrapper writes whole words in simulation too, as the macros
  // without a bit mask do.
  logic [WIDTH-1:0] write_mask;

  assign write_mask = MASKED ? wr_mask : '1;

  if (!MAPPED) begin : g_model

    // Read and write of one address in one clock return the old word, as the
    // PDK's two-port macros do, so callers forward the new word themselves.
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= (mem[wr_addr] & ~write_mask) | (wr_data & write_mask);
      end
    end

  end

`ifdef HD_MACROS
  if (MAPPED) begin : g_macro

    localparam int unsigned MAIN_W = hd_ram_macro_pkg::main_width(1'b1, TILING, WIDTH);

    hd_ram_2p_macro #(
        .WIDTH(MAIN_W),
        .DEPTH(DEPTH),
        .CELL (TILING.main_cell)
    ) u_macro (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data[MAIN_W-1:0]),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data[MAIN_W-1:0]),
        .wr_mask(write_mask[MAIN_W-1:0])
    );

    if (MAIN_W < WIDTH) begin : g_rest
      hd_ram_2p_macro #(
          .WIDTH(WIDTH - MAIN_W),
          .DEPTH(DEPTH),
          .CELL (TILING.rest_cell)
      ) u_macro (
          .clk    (clk),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data[WIDTH-1:MAIN_W]),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data[WIDTH-1:MAIN_W]),
          .wr_mask(write_mask[WIDTH-1:MAIN_W])
      );
    end

  end
`endif

endmodule
