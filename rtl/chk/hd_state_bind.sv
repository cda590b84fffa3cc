// =============================================================================
// hd_state_bind.sv
// Binds the block-state memory assertions
// =============================================================================

bind hd_ram_banked hd_ram_banked_chk u_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .overflow(overflow),
    .deferred(deferred)
);

bind hd_rate_records hd_rate_records_chk u_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(flush),
    .read (read),
    .write(held)
);
