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

bind hd_rate_records hd_rate_records_chk #(
    .STORED_LEN_W(STORED_LEN_W)
) u_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .flush (flush),
    .read  (read),
    .write (held),
    .record(write),
    .bytes (bytes)
);

bind hd_rate_slots hd_rate_slots_chk #(
    .STORED_LEN_W(STORED_LEN_W)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .prepare     (prepare),
    .slot_wr_en  (slot_wr_en),
    .slot_wr_addr(slot_wr_addr),
    .slot_wr_data(slot_wr_data),
    .role_hi     (role_hi),
    .role_lo     (role_lo),
    .role_trial  (role_trial),
    .hi_passes   (hi_slot.passes),
    .lo_passes   (lo_slot.passes),
    .trial_passes(trial_slot.passes),
    .rec_wr_en   (rec_wr_en),
    .rec_wr_data (rec_wr_data),
    .rd_en       (rd_en),
    .rd_addr     (rd_addr),
    .sent_held   (sent_held),
    .sent_block  (sent_block),
    .rec_writers ({info_valid, sent_held, prep_have, bound_mark, fill_held})
);
