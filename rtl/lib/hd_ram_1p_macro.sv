// =============================================================================
// hd_ram_1p_macro.sv
// One-port RAM tiled from IHP SG13G2 SRAM macros
// =============================================================================

module hd_ram_1p_macro #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned CELL   = 0,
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

  // ---------------------------------------------------------------------------
  // Macro shape
  // ---------------------------------------------------------------------------

  localparam int unsigned CELL_DEPTH = hd_ram_macro_pkg::shape(1'b0, CELL).depth;
  localparam int unsigned CELL_WIDTH = hd_ram_macro_pkg::shape(1'b0, CELL).width;
  localparam int unsigned CELL_AREA = hd_ram_macro_pkg::shape(1'b0, CELL).area;
  localparam int unsigned CELL_ADDR_W = $clog2(CELL_DEPTH);
  localparam int unsigned COLS = (WIDTH + CELL_WIDTH - 1) / CELL_WIDTH;
  localparam int unsigned ROWS = (DEPTH + CELL_DEPTH - 1) / CELL_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_W = COLS * CELL_WIDTH;

  // Memory table line for syn/memories.py, which Yosys cannot elaborate
`ifdef HD_MEMORY_TABLE
  $info("hd_macro %m 1p depth %0d width %0d macro %0dx%0d cols %0d rows %0d area %0d", DEPTH,
        WIDTH, CELL_DEPTH, CELL_WIDTH, COLS, ROWS, CELL_AREA);
`endif

  // ---------------------------------------------------------------------------
  // Address split and row select
  // ---------------------------------------------------------------------------

  logic [      PAD_W-1:0] wdata_pad;
  logic [      PAD_W-1:0] wmask_pad;
  logic [CELL_ADDR_W-1:0] cell_addr;
  logic [      ROW_W-1:0] row_sel;
  logic [      ROW_W-1:0] row_sel_q;
  logic [      PAD_W-1:0] dout      [ROWS];

  assign wdata_pad = PAD_W'(wdata);
  assign wmask_pad = PAD_W'(wmask);

  if (ADDR_W > CELL_ADDR_W) begin : g_split
    assign cell_addr = addr[CELL_ADDR_W-1:0];
    assign row_sel   = ROW_W'(addr[ADDR_W-1:CELL_ADDR_W]);
  end else begin : g_single
    assign cell_addr = CELL_ADDR_W'(addr);
    assign row_sel   = '0;
  end

  // The output row follows the last read, because a macro that is not read
  // holds its output as the behavioural model does.
  always_ff @(posedge clk) begin
    if (en && !we) begin
      row_sel_q <= row_sel;
    end
  end

  assign rdata = dout[row_sel_q][WIDTH-1:0];

  // ---------------------------------------------------------------------------
  // Macro array
  // ---------------------------------------------------------------------------

  for (genvar row = 0; row < ROWS; row++) begin : g_row

    logic cell_men;

    assign cell_men = en && (row_sel == ROW_W'(row));

    for (genvar col = 0; col < COLS; col++) begin : g_col
      case (CELL)
        0: begin : g_cell
          RM_IHPSG13_1P_64x64_c2_bm_bist u_cell (
              .A_CLK      (clk),
              .A_MEN      (cell_men),
              .A_WEN      (we),
              .A_REN      (~we),
              .A_ADDR     (cell_addr),
              .A_DIN      (wdata_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_DLY      (1'b1),
              .A_DOUT     (dout[row][col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BM       (wmask_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end
        1: begin : g_cell
          RM_IHPSG13_1P_256x8_c3_bm_bist u_cell (
              .A_CLK      (clk),
              .A_MEN      (cell_men),
              .A_WEN      (we),
              .A_REN      (~we),
              .A_ADDR     (cell_addr),
              .A_DIN      (wdata_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_DLY      (1'b1),
              .A_DOUT     (dout[row][col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BM       (wmask_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end
        2: begin : g_cell
          RM_IHPSG13_1P_256x16_c2_bm_bist u_cell (
              .A_CLK      (clk),
              .A_MEN      (cell_men),
              .A_WEN      (we),
              .A_REN      (~we),
              .A_ADDR     (cell_addr),
              .A_DIN      (wdata_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_DLY      (1'b1),
              .A_DOUT     (dout[row][col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BM       (wmask_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end
        3: begin : g_cell
          RM_IHPSG13_1P_256x32_c2_bm_bist u_cell (
              .A_CLK      (clk),
              .A_MEN      (cell_men),
              .A_WEN      (we),
              .A_REN      (~we),
              .A_ADDR     (cell_addr),
              .A_DIN      (wdata_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_DLY      (1'b1),
              .A_DOUT     (dout[row][col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BM       (wmask_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end
        4: begin : g_cell
          RM_IHPSG13_1P_256x48_c2_bm_bist u_cell (
              .A_CLK      (clk),
              .A_MEN      (cell_men),
              .A_WEN      (we),
              .A_REN      (~we),
              .A_ADDR     (cell_addr),
              .A_DIN      (wdata_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_DLY      (1'b1),
              .A_DOUT     (dout[row][col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BM       (wmask_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end
        5: begin : g_cell
          RM_IHPSG13_1P_256x64_c2_bm_bist u_cell (
              .A_CLK      (clk),
              .A_MEN      (cell_men),
              .A_WEN      (we),
              .A_REN      (~we),
              .A_ADDR     (cell_addr),
              .A_DIN      (wdata_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_DLY      (1'b1),
              .A_DOUT     (dout[row][col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BM       (wmask_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end
        6: begin : g_cell
          RM_IHPSG13_1P_512x8_c3_bm_bist u_cell (
              .A_CLK      (clk),
              .A_MEN      (cell_men),
              .A_WEN      (we),
              .A_REN      (~we),
              .A_ADDR     (cell_addr),
              .A_DIN      (wdata_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_DLY      (1'b1),
              .A_DOUT     (dout[row][col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BM       (wmask_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end
        7: begin : g_cell
          RM_IHPSG13_1P_512x16_c2_bm_bist u_cell (
              .A_CLK      (clk),
              .A_MEN      (cell_men),
              .A_WEN      (we),
              .A_REN      (~we),
              .A_ADDR     (cell_addr),
              .A_DIN      (wdata_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_DLY      (1'b1),
              .A_DOUT     (dout[row][col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BM       (wmask_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end
        8: begin : g_cell
          RM_IHPSG13_1P_512x32_c2_bm_bist u_cell (
              .A_CLK      (clk),
              .A_MEN      (cell_men),
              .A_WEN      (we),
              .A_REN      (~we),
              .A_ADDR     (cell_addr),
              .A_DIN      (wdata_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_DLY      (1'b1),
              .A_DOUT     (dout[row][col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BM       (wmask_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end
        9: begin : g_cell
          RM_IHPSG13_1P_512x64_c2_bm_bist u_cell (
              .A_CLK      (clk),
              .A_MEN      (cell_men),
              .A_WEN      (we),
              .A_REN      (~we),
              .A_ADDR     (cell_addr),
              .A_DIN      (wdata_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_DLY      (1'b1),
              .A_DOUT     (dout[row][col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BM       (wmask_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end
        10: begin : g_cell
          RM_IHPSG13_1P_1024x8_c2_bm_bist u_cell (
              .A_CLK      (clk),
              .A_MEN      (cell_men),
              .A_WEN      (we),
              .A_REN      (~we),
              .A_ADDR     (cell_addr),
              .A_DIN      (wdata_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_DLY      (1'b1),
              .A_DOUT     (dout[row][col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BM       (wmask_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end
        11: begin : g_cell
          RM_IHPSG13_1P_1024x16_c2_bm_bist u_cell (
              .A_CLK      (clk),
              .A_MEN      (cell_men),
              .A_WEN      (we),
              .A_REN      (~we),
              .A_ADDR     (cell_addr),
              .A_DIN      (wdata_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_DLY      (1'b1),
              .A_DOUT     (dout[row][col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BM       (wmask_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end
        12: begin : g_cell
          RM_IHPSG13_1P_1024x32_c2_bm_bist u_cell (
              .A_CLK      (clk),
              .A_MEN      (cell_men),
              .A_WEN      (we),
              .A_REN      (~we),
              .A_ADDR     (cell_addr),
              .A_DIN      (wdata_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_DLY      (1'b1),
              .A_DOUT     (dout[row][col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BM       (wmask_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end
        13: begin : g_cell
          RM_IHPSG13_1P_1024x64_c2_bm_bist u_cell (
              .A_CLK      (clk),
              .A_MEN      (cell_men),
              .A_WEN      (we),
              .A_REN      (~we),
              .A_ADDR     (cell_addr),
              .A_DIN      (wdata_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_DLY      (1'b1),
              .A_DOUT     (dout[row][col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BM       (wmask_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end
        14: begin : g_cell
          RM_IHPSG13_1P_2048x64_c2_bm_bist u_cell (
              .A_CLK      (clk),
              .A_MEN      (cell_men),
              .A_WEN      (we),
              .A_REN      (~we),
              .A_ADDR     (cell_addr),
              .A_DIN      (wdata_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_DLY      (1'b1),
              .A_DOUT     (dout[row][col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BM       (wmask_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end
        15: begin : g_cell
          RM_IHPSG13_1P_4096x8_c3_bm_bist u_cell (
              .A_CLK      (clk),
              .A_MEN      (cell_men),
              .A_WEN      (we),
              .A_REN      (~we),
              .A_ADDR     (cell_addr),
              .A_DIN      (wdata_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_DLY      (1'b1),
              .A_DOUT     (dout[row][col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BM       (wmask_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end
        16: begin : g_cell
          RM_IHPSG13_1P_4096x16_c3_bm_bist u_cell (
              .A_CLK      (clk),
              .A_MEN      (cell_men),
              .A_WEN      (we),
              .A_REN      (~we),
              .A_ADDR     (cell_addr),
              .A_DIN      (wdata_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_DLY      (1'b1),
              .A_DOUT     (dout[row][col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BM       (wmask_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end
        17: begin : g_cell
          RM_IHPSG13_1P_8192x32_c4 u_cell (
              .A_CLK (clk),
              .A_MEN (cell_men),
              .A_WEN (we),
              .A_REN (~we),
              .A_ADDR(cell_addr),
              .A_DIN (wdata_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_DLY (1'b1),
              .A_DOUT(dout[row][col*CELL_WIDTH+:CELL_WIDTH])
          );
        end
      endcase
    end

  end

endmodule
