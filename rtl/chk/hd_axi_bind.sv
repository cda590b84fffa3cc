// =============================================================================
// hd_axi_bind.sv
// Binds the AXI arbiter checkers
// =============================================================================

bind hd_axi_rd_arb hd_axi_rd_chk #(
    .CLIENTS        (CLIENTS),
    .OUTSTANDING_MAX(OUTSTANDING_MAX),
    .COUNT_W        (COUNT_W)
) u_rd_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .m_arvalid    (m_arvalid),
    .m_arready    (m_arready),
    .m_arid       (m_arid),
    .m_araddr     (m_araddr),
    .m_arlen      (m_arlen),
    .m_rvalid     (m_rvalid),
    .m_rready     (m_rready),
    .m_rid        (m_rid),
    .req_valid    (req_valid),
    .grant        (grant),
    .client_rready(client_rready),
    .r_hit        (r_hit),
    .outstanding  (outstanding)
);

bind hd_axi_wr_arb hd_axi_wr_chk #(
    .CLIENTS        (CLIENTS),
    .OUTSTANDING_MAX(OUTSTANDING_MAX),
    .ID_MAP         (ID_MAP),
    .COUNT_W        (COUNT_W)
) u_wr_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .m_awvalid     (m_awvalid),
    .m_awready     (m_awready),
    .m_awid        (m_awid),
    .m_awaddr      (m_awaddr),
    .m_awlen       (m_awlen),
    .m_wvalid      (m_wvalid),
    .m_wready      (m_wready),
    .m_wdata       (m_wdata),
    .m_wstrb       (m_wstrb),
    .m_wlast       (m_wlast),
    .m_bvalid      (m_bvalid),
    .m_bready      (m_bready),
    .m_bid         (m_bid),
    .req_valid     (req_valid),
    .offer         (offer),
    .grant         (grant),
    .take          (take),
    .aw_queue_ready(aw_queue_ready),
    .w_queue_ready (w_queue_ready),
    .b_hit         (b_hit),
    .w_take        (w_take),
    .client_wvalid (client_wvalid),
    .client_wlast  (client_wlast),
    .take_last     (take_last),
    .outstanding   (outstanding)
);
