// =============================================================================
// hd_rdhull_bind.sv
// Binds the hull checker
// =============================================================================

bind hd_rdhull hd_rdhull_chk #(
    .DEPTH(DEPTH)
) u_hd_rdhull_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .take         (take),
    .dist_count   (dist_count),
    .push         ((state == ST_DECIDE) && !(top_valid && slope_q >= top.slope)),
    .top_valid    (top_valid),
    .top_slope    (top.slope),
    .new_slope    (slope_q),
    .stack_size   (stack_size),
    .hull_requests({stack_rd_en, stack_wr_en, dist_rd_en, dist_wr_en}),
    .dist_valid   (dist_valid),
    .dist_ready   (dist_ready),
    .dist_pass    (dist_data.pass),
    .len_last     (len.last),
    .len_pass     (len.pass.pass),
    .table_valid  (table_valid),
    .table_ready  (table_ready),
    .table_line   (table_line)
);
