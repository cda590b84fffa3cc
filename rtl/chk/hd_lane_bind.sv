// =============================================================================
// hd_lane_bind.sv
// Binds the lane and lane writer checkers
// =============================================================================

bind hd_lane_wr hd_lane_wr_chk #(
    .OUTSTANDING(OUTSTANDING)
) u_hd_lane_wr_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .awvalid    (axi.awvalid),
    .awready    (axi.awready),
    .awaddr     (axi.awaddr),
    .awlen      (axi.awlen),
    .wvalid     (axi.wvalid),
    .wready     (axi.wready),
    .wdata      (axi.wdata),
    .wstrb      (axi.wstrb),
    .wlast      (axi.wlast),
    .bvalid     (axi.bvalid),
    .bready     (axi.bready),
    .bursts_sent(len_valid),
    .outstanding(4'(outstanding)),
    .beat_push  (beat_push),
    .beat_room  (beat_ready),
    .burst_push (aw_push),
    .burst_room (aw_ready),
    .done       (done),
    .mark_valid (mark_valid),
    .mark_push  (mark_push),
    .mark_room  (mark_ready),
    .start      (start),
    .block_room (addr_in_ready),
    .queued     (bursts_queued),
    .retired    (bursts_retired)
);

bind hd_lane hd_lane_chk u_hd_lane_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .start_take   (start_take),
    .owner_room   (owner_ready),
    .owner_count  (owner_count),
    .totals_push  (totals_push),
    .totals_room  (totals_room),
    .totals_count (totals_count),
    .written_count(written_count),
    .written      (written),
    .done_valid   (ctl.done_valid),
    .done_take    (done_take),
    .hull_ready   (hull_ready)
);
