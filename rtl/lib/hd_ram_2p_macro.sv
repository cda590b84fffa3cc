// =============================================================================
// hd_ram_2p_macro.sv
// Two-port RAM tiled from IHP SG13G2 SRAM macros
// =============================================================================

module hd_ram_2p_macro #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned CELL   = 0,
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

  // ---------------------------------------------------------------------------
  // Macro shape
  // ---------------------------------------------------------------------------

  localparam int unsigned CELL_DEPTH = hd_ram_macro_pkg::shape(1'b1, CELL).depth;
  localparam int unsigned CELL_WIDTH = hd_ram_macro_pkg::shape(1'b1, CELL).width;
  localparam int unsigned CELL_AREA = hd_ram_macro_pkg::shape(1'b1, CELL).area;
  localparam int unsigned CELL_ADDR_W = $clog2(CELL_DEPTH);
  localparam int unsigned COLS = (WIDTH + CELL_WIDTH - 1) / CELL_WIDTH;
  localparam int unsigned ROWS = (DEPTH + CELL_DEPTH - 1) / CELL_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_W = COLS * CELL_WIDTH;

  // Memory table line for syn/memories.py, which Yosys cannot elaborate
`ifdef HD_MEMORY_TABLE
  $info("hd_macro %m 2p depth %0d width %0d macro %0dx%0d cols %0d rows %0d area %0d", DEPTH,
        WIDTH, CELL_DEPTH, CELL_WIDTH, COLS, ROWS, CELL_AREA);
`endif

  // ---------------------------------------------------------------------------
  // Address split and row select
  // ---------------------------------------------------------------------------

  logic [      PAD_W-1:0] wr_data_pad;
  logic [      PAD_W-1:0] wr_mask_pad;
  logic [CELL_ADDR_W-1:0] wr_cell_addr;
  logic [CELL_ADDR_W-1:0] rd_cell_addr;
  logic [      ROW_W-1:0] wr_row;
  logic [      ROW_W-1:0] rd_row;
  logic [      ROW_W-1:0] rd_row_q;
  logic [      PAD_W-1:0] dout         [ROWS];

  assign wr_data_pad = PAD_W'(wr_data);
  assign wr_mask_pad = PAD_W'(wr_mask);

  if (ADDR_W > CELL_ADDR_W) begin : g_split
    assign wr_cell_addr = wr_addr[CELL_ADDR_W-1:0];
    assign rd_cell_addr = rd_addr[CELL_ADDR_W-1:0];
    assign wr_row       = ROW_W'(wr_addr[ADDR_W-1:CELL_ADDR_W]);
    assign rd_row       = ROW_W'(rd_addr[ADDR_W-1:CELL_ADDR_W]);
  end else begin : g_single
    assign wr_cell_addr = CELL_ADDR_W'(wr_addr);
    assign rd_cell_addr = CELL_ADDR_W'(rd_addr);
    assign wr_row       = '0;
    assign rd_row       = '0;
  end

  // The output row follows the last read, because a macro that is not read
  // holds its output as the behavioural model does.
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_row_q <= rd_row;
    end
  end

  assign rd_data = dout[rd_row_q][WIDTH-1:0];

  // ---------------------------------------------------------------------------
  // Macro array
  // ---------------------------------------------------------------------------

  // Port A writes and port B reads. On one address in one clock the macro
  // returns the old word, which the wrapper's callers already assume.
  for (genvar row = 0; row < ROWS; row++) begin : g_row

    logic write_men;
    logic read_men;

    assign write_men = wr_en && (wr_row == ROW_W'(row));
    assign read_men  = rd_en && (rd_row == ROW_W'(row));

    for (genvar col = 0; col < COLS; col++) begin : g_col
      // Port A only writes, so its data output is left open.
      /* verilator lint_off PINCONNECTEMPTY */
      case (CELL)
        0: begin : g_cell
          RM_IHPSG13_2P_256x8_c2_bm_bist u_cell (
              .A_CLK      (clk),
              .A_MEN      (write_men),
              .A_WEN      (1'b1),
              .A_REN      (1'b0),
              .A_ADDR     (wr_cell_addr),
              .A_DIN      (wr_data_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_DLY      (1'b1),
              .A_DOUT     (),
              .A_BM       (wr_mask_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (clk),
              .B_MEN      (read_men),
              .B_WEN      (1'b0),
              .B_REN      (1'b1),
              .B_ADDR     (rd_cell_addr),
              .B_DIN      ('0),
              .B_DLY      (1'b1),
              .B_DOUT     (dout[row][col*CELL_WIDTH+:CELL_WIDTH]),
              .B_BM       ('0),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end
        1: begin : g_cell
          RM_IHPSG13_2P_256x16_c2_bm_bist u_cell (
              .A_CLK      (clk),
              .A_MEN      (write_men),
              .A_WEN      (1'b1),
              .A_REN      (1'b0),
              .A_ADDR     (wr_cell_addr),
              .A_DIN      (wr_data_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_DLY      (1'b1),
              .A_DOUT     (),
              .A_BM       (wr_mask_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (clk),
              .B_MEN      (read_men),
              .B_WEN      (1'b0),
              .B_REN      (1'b1),
              .B_ADDR     (rd_cell_addr),
              .B_DIN      ('0),
              .B_DLY      (1'b1),
              .B_DOUT     (dout[row][col*CELL_WIDTH+:CELL_WIDTH]),
              .B_BM       ('0),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end
        2: begin : g_cell
          RM_IHPSG13_2P_256x32_c2_bm_bist u_cell (
              .A_CLK      (clk),
              .A_MEN      (write_men),
              .A_WEN      (1'b1),
              .A_REN      (1'b0),
              .A_ADDR     (wr_cell_addr),
              .A_DIN      (wr_data_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_DLY      (1'b1),
              .A_DOUT     (),
              .A_BM       (wr_mask_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (clk),
              .B_MEN      (read_men),
              .B_WEN      (1'b0),
              .B_REN      (1'b1),
              .B_ADDR     (rd_cell_addr),
              .B_DIN      ('0),
              .B_DLY      (1'b1),
              .B_DOUT     (dout[row][col*CELL_WIDTH+:CELL_WIDTH]),
              .B_BM       ('0),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end
        3: begin : g_cell
          RM_IHPSG13_2P_512x8_c2_bm_bist u_cell (
              .A_CLK      (clk),
              .A_MEN      (write_men),
              .A_WEN      (1'b1),
              .A_REN      (1'b0),
              .A_ADDR     (wr_cell_addr),
              .A_DIN      (wr_data_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_DLY      (1'b1),
              .A_DOUT     (),
              .A_BM       (wr_mask_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (clk),
              .B_MEN      (read_men),
              .B_WEN      (1'b0),
              .B_REN      (1'b1),
              .B_ADDR     (rd_cell_addr),
              .B_DIN      ('0),
              .B_DLY      (1'b1),
              .B_DOUT     (dout[row][col*CELL_WIDTH+:CELL_WIDTH]),
              .B_BM       ('0),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end
        4: begin : g_cell
          RM_IHPSG13_2P_512x16_c2_bm_bist u_cell (
              .A_CLK      (clk),
              .A_MEN      (write_men),
              .A_WEN      (1'b1),
              .A_REN      (1'b0),
              .A_ADDR     (wr_cell_addr),
              .A_DIN      (wr_data_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_DLY      (1'b1),
              .A_DOUT     (),
              .A_BM       (wr_mask_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (clk),
              .B_MEN      (read_men),
              .B_WEN      (1'b0),
              .B_REN      (1'b1),
              .B_ADDR     (rd_cell_addr),
              .B_DIN      ('0),
              .B_DLY      (1'b1),
              .B_DOUT     (dout[row][col*CELL_WIDTH+:CELL_WIDTH]),
              .B_BM       ('0),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end
        5: begin : g_cell
          RM_IHPSG13_2P_512x32_c2_bm_bist u_cell (
              .A_CLK      (clk),
              .A_MEN      (write_men),
              .A_WEN      (1'b1),
              .A_REN      (1'b0),
              .A_ADDR     (wr_cell_addr),
              .A_DIN      (wr_data_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_DLY      (1'b1),
              .A_DOUT     (),
              .A_BM       (wr_mask_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (clk),
              .B_MEN      (read_men),
              .B_WEN      (1'b0),
              .B_REN      (1'b1),
              .B_ADDR     (rd_cell_addr),
              .B_DIN      ('0),
              .B_DLY      (1'b1),
              .B_DOUT     (dout[row][col*CELL_WIDTH+:CELL_WIDTH]),
              .B_BM       ('0),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end
        6: begin : g_cell
          RM_IHPSG13_2P_1024x16_c2_bm_bist u_cell (
              .A_CLK      (clk),
              .A_MEN      (write_men),
              .A_WEN      (1'b1),
              .A_REN      (1'b0),
              .A_ADDR     (wr_cell_addr),
              .A_DIN      (wr_data_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_DLY      (1'b1),
              .A_DOUT     (),
              .A_BM       (wr_mask_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (clk),
              .B_MEN      (read_men),
              .B_WEN      (1'b0),
              .B_REN      (1'b1),
              .B_ADDR     (rd_cell_addr),
              .B_DIN      ('0),
              .B_DLY      (1'b1),
              .B_DOUT     (dout[row][col*CELL_WIDTH+:CELL_WIDTH]),
              .B_BM       ('0),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end
        7: begin : g_cell
          RM_IHPSG13_2P_1024x32_c2_bm_bist u_cell (
              .A_CLK      (clk),
              .A_MEN      (write_men),
              .A_WEN      (1'b1),
              .A_REN      (1'b0),
              .A_ADDR     (wr_cell_addr),
              .A_DIN      (wr_data_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_DLY      (1'b1),
              .A_DOUT     (),
              .A_BM       (wr_mask_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (clk),
              .B_MEN      (read_men),
              .B_WEN      (1'b0),
              .B_REN      (1'b1),
              .B_ADDR     (rd_cell_addr),
              .B_DIN      ('0),
              .B_DLY      (1'b1),
              .B_DOUT     (dout[row][col*CELL_WIDTH+:CELL_WIDTH]),
              .B_BM       ('0),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end
        8: begin : g_cell
          RM_IHPSG13_2P_64x22_c2 u_cell (
              .A_CLK (clk),
              .A_MEN (write_men),
              .A_WEN (1'b1),
              .A_REN (1'b0),
              .A_ADDR(wr_cell_addr),
              .A_DIN (wr_data_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_DLY (1'b1),
              .A_DOUT(),
              .B_CLK (clk),
              .B_MEN (read_men),
              .B_WEN (1'b0),
              .B_REN (1'b1),
              .B_ADDR(rd_cell_addr),
              .B_DIN ('0),
              .B_DLY (1'b1),
              .B_DOUT(dout[row][col*CELL_WIDTH+:CELL_WIDTH])
          );
        end
        9: begin : g_cell
          RM_IHPSG13_2P_64x32_c2 u_cell (
              .A_CLK (clk),
              .A_MEN (write_men),
              .A_WEN (1'b1),
              .A_REN (1'b0),
              .A_ADDR(wr_cell_addr),
              .A_DIN (wr_data_pad[col*CELL_WIDTH+:CELL_WIDTH]),
              .A_DLY (1'b1),
              .A_DOUT(),
              .B_CLK (clk),
              .B_MEN (read_men),
              .B_WEN (1'b0),
              .B_REN (1'b1),
              .B_ADDR(rd_cell_addr),
              .B_DIN ('0),
              .B_DLY (1'b1),
              .B_DOUT(dout[row][col*CELL_WIDTH+:CELL_WIDTH])
          );
        end
      endcase
      /* verilator lint_on PINCONNECTEMPTY */
    end

  end

endmodule
