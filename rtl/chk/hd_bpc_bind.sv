// =============================================================================
// hd_bpc_bind.sv
// Binds the bit-plane coder checkers
// =============================================================================

bind hd_bpc hd_bpc_chk u_hd_bpc_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .flush            (flush),
    .idle             (idle),
    .fill_valid       (fill_valid),
    .start_valid      (start_valid),
    .start_ready      (start_ready),
    .sym_valid        (sym.valid),
    .sym_ready        (sym.ready),
    .sym              (sym.sym),
    .dist_valid       (dist_valid),
    .dist_ready       (dist_ready),
    .dist_data        (dist_data),
    .zero_planes_valid(zero_planes_valid),
    .eta_we           (eta_we[hd_pkg::PASS_SIG]),
    .eta_bank         (eta_bank[hd_pkg::PASS_SIG]),
    .rd_req           (rd_req),
    .rd_grant         (rd_grant),
    .progress         (progress),
    .next_plane       (next_plane),
    .bank_write       (bank_write),
    .bank_read        (bank_read),
    .sum_rd_en        (sum_rd_en),
    .sum_wr_en        (sum_wr_en)
);

bind hd_bpc_pass hd_bpc_pass_chk #(
    .KIND(KIND)
) u_hd_bpc_pass_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .column_go  (column_go),
    .first_plane(first_plane),
    .plane      (plane),
    .stripe     (stripe),
    .column     (column_abs),
    .width      (width),
    .read_go    (|rd_grant),
    .read_next  (preload_slot),
    .read_group (preload_slot ? 8'd0 : read_group),
    .progress   (progress),
    .lead_sig   (lead_sig),
    .lead_ref   (lead_ref),
    .push_valid (push_valid),
    .push_ready (push_ready),
    .push_sym   (push_sym)
);
