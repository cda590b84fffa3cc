// =============================================================================
// hd_quant_chk.sv
// Buffer ownership and handshake checks of hd_quant
// =============================================================================

module hd_quant_chk
  import hd_pkg::*;
  import hd_quant_pkg::*;
#(
    parameter  int unsigned SEG_BUFFERS = 16,
    localparam int unsigned BUF_ID_W    = $clog2(SEG_BUFFERS)
) (
    input logic clk,
    input logic rst_n,
    input logic live,
    input logic flush,

    // staging buffers
    input logic [SEG_BUFFERS-1:0]      buffer_free,
    input logic [     QBANDS-1:0]      open_flag,
    input logic [     QBANDS-1:0][4:0] open_buffer,
    input logic                        release_valid,
    input logic [            4:0]      release_buffer,
    input logic                        c_fire,
    input logic                        seg_start,
    input logic [            4:0]      free_id,

    // ports
    input logic                              coef_ready,
    input logic                              awvalid,
    input logic                              awready,
    input logic [                ADDR_W-1:0] awaddr,
    input logic [                       7:0] awlen,
    input logic                              wvalid,
    input logic                              wready,
    input logic                              bready,
    input logic [$clog2(WRITES_MAX + 1)-1:0] outstanding,
    input logic                              rowrdy_valid,
    input logic                              rowrdy_ready,
    input logic                              done_valid,
    input logic                              done_ready,

    // band table banks
    input logic [1:0] banks_held,
    input logic [1:0] bank_ready,
    input logic       entry_valid,
    input logic       setup_bank
);

  logic              aw_wait_q;
  logic [ADDR_W-1:0] awaddr_q;
  logic [       7:0] awlen_q;
  logic              w_wait_q;
  logic              done_wait_q;

  always_ff @(posedge clk) begin
    aw_wait_q   <= awvalid && !awready;
    awaddr_q    <= awaddr;
    awlen_q     <= awlen;
    w_wait_q    <= wvalid && !wready;
    done_wait_q <= done_valid && !done_ready;
  end

  // ---------------------------------------------------------------------------
  // An open segment owns its staging buffer
  // ---------------------------------------------------------------------------

  for (genvar b = 0; b < QBANDS; b++) begin : g_band
    a_open_owned :
    assert property (@(posedge clk) disable iff (!rst_n || flush || !live)
      (!open_flag[b] || (32'(open_buffer[b]) < SEG_BUFFERS
                         && !buffer_free[BUF_ID_W'(open_buffer[b])])));
  end

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n || !live)
    (!(c_fire && seg_start) || (32'(free_id) < SEG_BUFFERS && buffer_free[BUF_ID_W'(free_id)])));

  // A flush frees every buffer while announced bursts still drain, so the
  // check holds outside a flush only.
  a_release_used :
  assert property (@(posedge clk) disable iff (!rst_n || !live || flush)
    (!release_valid || (32'(release_buffer) < SEG_BUFFERS
                        && !buffer_free[BUF_ID_W'(release_buffer)])));

  // ---------------------------------------------------------------------------
  // AXI write rules
  // ---------------------------------------------------------------------------

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!aw_wait_q || (awvalid && awaddr == awaddr_q && awlen == awlen_q)));

  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!awvalid || (12'(awaddr[11:4]) + 12'(awlen[3:0]) <= 12'd255 && awlen <= 8'd15)));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (!w_wait_q || wvalid));

  a_bready :
  assert property (@(posedge clk) disable iff (!rst_n || !live) bready);

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) (32'(outstanding) <= WRITES_MAX));

  // ---------------------------------------------------------------------------
  // Band table banks
  // ---------------------------------------------------------------------------

  a_banks_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush) (banks_held <= 2'd2));

  // a setup never writes the bank of a component that may stream
  a_setup_bank :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    (!entry_valid || !bank_ready[setup_bank]));

  // ---------------------------------------------------------------------------
  // Readiness and completion
  // ---------------------------------------------------------------------------

  // the scheduler counts every report, so it never refuses one
  a_rowrdy_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !live) (!rowrdy_valid || rowrdy_ready));

  a_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush) (!done_wait_q || done_valid));

  a_coef_reset :
  assert property (@(posedge clk) (rst_n && live) || !coef_ready);

  // ---------------------------------------------------------------------------
  // Handshakes as sequences, for simulation only
  // ---------------------------------------------------------------------------

`ifndef FORMAL
  s_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ) && $stable(
      awlen
  ));

  s_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid);

  s_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    done_valid && !done_ready |=> done_valid);
`endif

endmodule
