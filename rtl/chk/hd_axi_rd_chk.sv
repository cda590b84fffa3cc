// =============================================================================
// hd_axi_rd_chk.sv
// Assertions of the AXI read arbiter
// =============================================================================

module hd_axi_rd_chk
  import hd_pkg::*;
#(
    parameter int unsigned CLIENTS         = 2,
    parameter int unsigned OUTSTANDING_MAX = 8,
    parameter int unsigned COUNT_W         = 4
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             flush,
    input logic                             m_arvalid,
    input logic                             m_arready,
    input logic [AXI_ID_W-1:0]              m_arid,
    input logic [  ADDR_W-1:0]              m_araddr,
    input logic [         7:0]              m_arlen,
    input logic                             m_rvalid,
    input logic                             m_rready,
    input logic [AXI_ID_W-1:0]              m_rid,
    input logic [ CLIENTS-1:0]              req_valid,
    input logic [ CLIENTS-1:0]              grant,
    input logic [ CLIENTS-1:0]              client_rready,
    input logic [ CLIENTS-1:0]              r_hit,
    input logic [ CLIENTS-1:0][COUNT_W-1:0] outstanding
);

  // ---------------------------------------------------------------------------
  // Port rules
  // ---------------------------------------------------------------------------

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_arvalid && !m_rready);

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_arvalid && !m_arready |=> m_arvalid && $stable(
      {m_arid, m_araddr, m_arlen}
  ));

  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_arvalid |-> m_arlen < 8'(AXI_LEN_MAX) && m_araddr[3:0] == 4'd0
      && 13'(m_araddr[11:0]) + ((13'(m_arlen) + 13'd1) << 4) <= 13'h1000);

  a_ar_id :
  assert property (@(posedge clk) disable iff (!rst_n) m_arvalid |-> m_arid < AXI_ID_W'(CLIENTS));

  // ---------------------------------------------------------------------------
  // Responses and outstanding bursts
  // ---------------------------------------------------------------------------

  a_r_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rvalid |-> m_rid < AXI_ID_W'(CLIENTS) && outstanding[m_rid[$clog2(
      CLIENTS+1
  )-1:0]] != '0);

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    a_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        outstanding[c] <= COUNT_W'(OUTSTANDING_MAX));

    // A client never stalls its own read data
    a_rready_held :
    assert property (@(posedge clk) disable iff (!rst_n || flush) r_hit[c] |-> client_rready[c]);

    a_request_held :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
        req_valid[c] && !grant[c] |=> req_valid[c]);
  end

  a_grant_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  // ---------------------------------------------------------------------------
  // Flush
  // ---------------------------------------------------------------------------

  a_no_grant_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> grant == '0);

  // No client, the block fetch included, still offers an address when a
  // flush ends, so no burst of an aborted tile can reach the port later.
  a_no_offer_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(flush) |-> req_valid == '0);

  logic flush_q;

  always_ff @(posedge clk) begin
    flush_q <= rst_n && flush;
  end

  a_no_offer_after_flush_f :
  assert property (@(posedge clk) !rst_n || !flush_q || flush || req_valid == '0);

endmodule
