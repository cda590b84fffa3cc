// =============================================================================
// hd_axi_wr_chk.sv
// Assertions of the AXI write arbiter
// =============================================================================

module hd_axi_wr_chk
  import hd_pkg::*;
  import hd_axi_pkg::*;
#(
    parameter int unsigned CLIENTS         = 1,
    parameter int unsigned OUTSTANDING_MAX = 8,
    parameter hd_id_map_t  ID_MAP          = identity_id_map(),
    parameter int unsigned COUNT_W         = 4
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               flush,
    input logic                               m_awvalid,
    input logic                               m_awready,
    input logic [  AXI_ID_W-1:0]              m_awid,
    input logic [    ADDR_W-1:0]              m_awaddr,
    input logic [           7:0]              m_awlen,
    input logic                               m_wvalid,
    input logic                               m_wready,
    input logic [AXI_DATA_W-1:0]              m_wdata,
    input logic [AXI_STRB_W-1:0]              m_wstrb,
    input logic                               m_wlast,
    input logic                               m_bvalid,
    input logic                               m_bready,
    input logic [  AXI_ID_W-1:0]              m_bid,
    input logic [   CLIENTS-1:0]              req_valid,
    input logic [   CLIENTS-1:0]              offer,
    input logic [   CLIENTS-1:0]              grant,
    input logic                               take,
    input logic                               aw_queue_ready,
    input logic                               w_queue_ready,
    input logic [   CLIENTS-1:0]              b_hit,
    input logic [   CLIENTS-1:0]              w_take,
    input logic [   CLIENTS-1:0]              client_wvalid,
    input logic [   CLIENTS-1:0]              client_wlast,
    input logic [   CLIENTS-1:0]              take_last,
    input logic [   CLIENTS-1:0][COUNT_W-1:0] outstanding
);

  // ---------------------------------------------------------------------------
  // Port rules
  // ---------------------------------------------------------------------------

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_awvalid && !m_wvalid && !m_bready);

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_awvalid && !m_awready |=> m_awvalid && $stable(
      {m_awid, m_awaddr, m_awlen}
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wvalid && !m_wready |=> m_wvalid && $stable(
      {m_wdata, m_wstrb, m_wlast}
  ));

  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_awvalid |-> m_awlen < 8'(AXI_LEN_MAX) && m_awaddr[3:0] == 4'd0
      && 13'(m_awaddr[11:0]) + ((13'(m_awlen) + 13'd1) << 4) <= 13'h1000);

  a_bready_high :
  assert property (@(posedge clk) rst_n |-> m_bready);

  // ---------------------------------------------------------------------------
  // Responses and outstanding bursts
  // ---------------------------------------------------------------------------

  logic b_known;

  always_comb begin
    b_known = 1'b0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (m_bid == ID_MAP[c] && outstanding[c] != '0) begin
        b_known = 1'b1;
      end
    end
  end

  a_b_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_bvalid |-> b_known);

  a_b_hit_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(b_hit));

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    a_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        outstanding[c] <= COUNT_W'(OUTSTANDING_MAX));

    // The client's own WLAST agrees with the beat count of its burst
    a_wlast_match :
    assert property (@(posedge clk) disable iff (!rst_n) w_take[c] && client_wvalid[c] |-> client_wlast[c] == take_last[c]);

    a_request_held :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
        req_valid[c] && !grant[c] |=> req_valid[c]);

    a_offer_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        offer[c] |-> outstanding[c] < COUNT_W'(OUTSTANDING_MAX));

    a_grant_offered :
    assert property (@(posedge clk) disable iff (!rst_n) grant[c] |-> offer[c] && req_valid[c]);

    a_b_hit_owed :
    assert property (@(posedge clk) disable iff (!rst_n) b_hit[c] |-> outstanding[c] != '0);
  end

  a_grant_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  a_offer_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(offer));

  // ---------------------------------------------------------------------------
  // Address and data queues
  // ---------------------------------------------------------------------------

  // An offer holds its queue entries, so a taken address always has room
  a_take_room :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> aw_queue_ready && w_queue_ready);

  a_take_grant :
  assert property (@(posedge clk) disable iff (!rst_n) take == (grant != '0));

  // ---------------------------------------------------------------------------
  // Flush
  // ---------------------------------------------------------------------------

  a_no_grant_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> grant == '0);

  a_no_offer_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(flush) |-> req_valid == '0);

  logic flush_q;

  always_ff @(posedge clk) begin
    flush_q <= rst_n && flush;
  end

  a_no_offer_after_flush_f :
  assert property (@(posedge clk) !rst_n || !flush_q || flush || req_valid == '0);

endmodule
