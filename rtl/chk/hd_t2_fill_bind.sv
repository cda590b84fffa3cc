// =============================================================================
// hd_t2_fill_bind.sv
// Binds the fill record memory assertions of the packet stage
// =============================================================================

bind hd_t2_fill hd_t2_fill_chk u_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .flush (flush),
    .rewind(rewind),
    .clear (clear),
    .write (write)
);
