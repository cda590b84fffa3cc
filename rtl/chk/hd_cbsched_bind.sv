// =============================================================================
// hd_cbsched_bind.sv
// Binds the scheduler checks into every hd_cbsched
// =============================================================================

bind hd_cbsched hd_cbsched_chk #(
    .NUM_CODERS(NUM_CODERS)
) u_cbsched_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .live            (live),
    .flush           (flush),
    .rob_owner       (rob_owner),
    .rob_head        (rob_head),
    .rob_tail        (rob_tail),
    .rob_count       (rob_count),
    .retire_fire     (retire_fire),
    .emit            (emit),
    .pending_valid   (pending_valid),
    .pending_rob     (pending_rob),
    .assign_fire     (assign_fire),
    .chosen_lane     (chosen_lane),
    .lane_load       (lane_load),
    .lane_count      (lane_count),
    .lane_rob        (lane_rob),
    .lane_started    (lane_started),
    .lane_pop        (lane_pop),
    .lane_idle       (lane_idle),
    .fill_valid      (fill_valid),
    .lane_start_valid(lane_start_valid),
    .lane_start_ready(lane_start_ready),
    .arvalid         (axi.arvalid),
    .arready         (axi.arready),
    .araddr          (axi.araddr),
    .arlen           (axi.arlen),
    .rvalid          (axi.rvalid),
    .rready          (axi.rready),
    .rowrdy_valid    (rowrdy.valid),
    .rowrdy_ready    (rowrdy.ready),
    .done_valid      (done.valid),
    .done_ready      (done.ready),
    .done_tok        (done.tok)
);
