// =============================================================================
// hd_quant_bind.sv
// Binds the quantizer checks into every hd_quant
// =============================================================================

bind hd_quant hd_quant_chk #(
    .SEG_BUFFERS(SEG_BUFFERS)
) u_quant_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .live          (live),
    .flush         (flush),
    .buffer_free   (buffer_free),
    .open_flag     (open_flag),
    .open_buffer   (open_buffer),
    .release_valid (release_valid),
    .release_buffer(release_buffer),
    .c_fire        (c_fire),
    .seg_start     (op_c.seg_start),
    .free_id       (free_id),
    .coef_ready    (coef.ready),
    .awvalid       (axi.awvalid),
    .awready       (axi.awready),
    .awaddr        (axi.awaddr),
    .awlen         (axi.awlen),
    .wvalid        (axi.wvalid),
    .wready        (axi.wready),
    .bready        (axi.bready),
    .outstanding   (u_writer.outstanding),
    .rowrdy_valid  (rowrdy.valid),
    .rowrdy_ready  (rowrdy.ready),
    .done_valid    (done.valid),
    .done_ready    (done.ready),
    .banks_held    (banks_held),
    .bank_ready    (bank_ready),
    .entry_valid   (entry_valid),
    .setup_bank    (setup_bank)
);
