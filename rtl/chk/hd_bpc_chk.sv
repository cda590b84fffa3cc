// =============================================================================
// hd_bpc_chk.sv
// Assertions on the bit-plane coder streams
// =============================================================================

module hd_bpc_chk
  import hd_pkg::*;
  import hd_bpc_pkg::*;
(
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               flush,
    input logic                                               idle,
    input logic                                               fill_valid,
    input logic                                               start_valid,
    input logic                                               start_ready,
    input logic                                               sym_valid,
    input logic                                               sym_ready,
    input hd_sym_t                                            sym,
    input logic                                               dist_valid,
    input logic                                               dist_ready,
    input hd_dist_t                                           dist_data,
    input logic                                               zero_planes_valid,
    input logic             [ETA_WRITES-1:0]                  eta_we,
    input logic             [ETA_WRITES-1:0][READ_BANK_W-1:0] eta_bank,
    input logic             [           2:0][   WIN_ROWS-1:0] rd_req,
    input logic             [           2:0][   WIN_ROWS-1:0] rd_grant,
    input hd_bpc_progress_t [           2:0]                  progress,
    input logic             [   PLANE_W-1:0]                  next_plane,
    input logic             [READ_BANKS-1:0]                  bank_write,
    input logic             [READ_BANKS-1:0]                  bank_read,
    input logic                                               sum_rd_en,
    input logic                                               sum_wr_en
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // ---------------------------------------------------------------------------
  // Block sequence
  // ---------------------------------------------------------------------------

  logic block_open;
  logic zero_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      block_open <= 1'b0;
      zero_seen  <= 1'b0;
    end else begin
      if (start_valid && start_ready) begin
        block_open <= 1'b1;
        zero_seen  <= 1'b0;
      end
      if (zero_planes_valid) begin
        zero_seen <= 1'b1;
      end
      if (sym_valid && sym_ready && sym.op == SYM_BLOCK_END) begin
        block_open <= 1'b0;
      end
    end
  end

  a_fill_idle :
  assert property (fill_valid |-> idle);

  a_start_idle :
  assert property (start_ready |-> idle);

  a_zero_once :
  assert property (zero_planes_valid |-> block_open && !zero_seen);

  a_symbol_after_zero :
  assert property (sym_valid |-> block_open && zero_seen);

  // ---------------------------------------------------------------------------
  // Streams
  // ---------------------------------------------------------------------------

  a_sym_hold :
  assert property (sym_valid && !sym_ready |=> sym_valid && $stable(sym));

  a_dist_hold :
  assert property (dist_valid && !dist_ready |=> dist_valid && $stable(dist_data));

  // ---------------------------------------------------------------------------
  // Memory ports
  // ---------------------------------------------------------------------------

  // the four rows of a stripe always fall in different banks
  for (genvar i = 0; i < ETA_WRITES; i++) begin : g_eta_row
    for (genvar j = i + 1; j < ETA_WRITES; j++) begin : g_other
      a_eta_banks_apart :
      assert property (eta_we[i] && eta_we[j] |-> eta_bank[i] != eta_bank[j]);
    end
  end

  a_grant_requested :
  assert property ((rd_grant & ~rd_req) == '0);

  // samples are decoded at the banks with the masks of the plane last started
  for (genvar e = 0; e < 3; e++) begin : g_read_plane
    a_read_in_plane :
    assert property (rd_req[e] != '0 |-> progress[e].plane == next_plane);
  end

  a_write_no_read :
  assert property ((bank_write & bank_read) == '0);

  // the stripe summary has one port
  a_summary_one_port :
  assert property (!(sum_rd_en && sum_wr_en));

  // ---------------------------------------------------------------------------
  // Distortion tables
  // ---------------------------------------------------------------------------

  // The column sums of the pass engines take TS as linear in its index and TR
  // as linear in the distance of its index from the middle.
  localparam int unsigned MIDDLE = hd_dist_tables_pkg::DIST_INDEX / 2;

  initial begin
    for (int i = 0; i < hd_dist_tables_pkg::DIST_INDEX; i++) begin
      a_ts_linear :
      assert (int'(hd_dist_tables_pkg::TS[i]) == int'(hd_dist_tables_pkg::TS[0]) +
              i * (int'(hd_dist_tables_pkg::TS[1]) - int'(hd_dist_tables_pkg::TS[0])));
    end
    for (int j = 0; j < MIDDLE; j++) begin
      a_tr_linear :
      assert (int'(hd_dist_tables_pkg::TR[MIDDLE+j]) == int'(hd_dist_tables_pkg::TR[MIDDLE]) +
              j * (int'(hd_dist_tables_pkg::TR[MIDDLE+1]) - int'(hd_dist_tables_pkg::TR[MIDDLE])) &&
              hd_dist_tables_pkg::TR[MIDDLE-1-j] == hd_dist_tables_pkg::TR[MIDDLE+j]);
    end
  end

endmodule
