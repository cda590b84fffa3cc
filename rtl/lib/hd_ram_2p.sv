// =============================================================================
// hd_ram_2p.sv
// Two-port RAM wrapper, one read and one write
// =============================================================================

module hd_ram_2p #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 1024,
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

  // Arrays up to FLOP_BITS_MAX stay in flops. HD_MACROS is set by the
  // synthesis scripts only, so simulation always runs the array below.
`ifdef HD_MACROS
  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam bit MAPPED = (WIDTH * DEPTH) > FLOP_BITS_MAX;

`ifdef HD_MEMORY_TABLE
  if (!MAPPED) begin : g_report
    $info("hd_memory %m 2p depth %0d width %0d flops", DEPTH, WIDTH);
  end
`endif
`else
  localparam bit MAPPED = 1'b0;
`endif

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
        mem[wr_addr] <= (mem[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
      end
    end

  end else begin : g_macro

    hd_ram_2p_macro #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_macro (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .wr_mask(wr_mask)
    );

  end

endmodule
