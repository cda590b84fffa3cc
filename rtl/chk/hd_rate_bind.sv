// =============================================================================
// hd_rate_bind.sv
// Binds the rate stage assertions
// =============================================================================

bind hd_rate hd_rate_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .arvalid       (axi.arvalid),
    .arready       (axi.arready),
    .araddr        (axi.araddr),
    .arlen         (axi.arlen),
    .rvalid        (axi.rvalid),
    .rready        (axi.rready),
    .beats_ready   (u_fetch.r_room),
    .alloc_valid   (alloc.valid),
    .alloc_ready   (alloc.ready),
    .fill_valid    (alloc.fill_valid),
    .fill_ready    (alloc.fill_ready),
    .fill_record   ({alloc.fill_layer, alloc.fill_block, alloc.fill_passes, alloc.fill_bytes}),
    .done_valid    (done.valid),
    .done_ready    (done.ready),
    .contrib_valid (contrib_bus.valid),
    .contrib_ready (contrib_bus.ready),
    .sweep_go      (sweep_go),
    .sweep_running (sweep_running),
    .packet_valid  (packet_valid),
    .pending_ready (packet_room),
    .searching     (searching),
    .lo            (search_lo),
    .hi            (search_hi),
    .role_hi       (role_hi),
    .role_lo       (role_lo),
    .role_trial    (role_trial),
    .searched      (searched),
    .threshold     (threshold),
    .cache_wr_en   (cache_wr_en),
    .cache_wr_data (cache_wr_data),
    .cache_wr_index(cache_wr_index),
    .load_passes   (total_passes),
    .load_streamed (streamed)
);

// pass-table loader
bind hd_rate_load hd_rate_load_chk #(
    .ENTRIES(ENTRIES)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .start         (start),
    .busy          (busy),
    .layout        (layout),
    .streamed      (streamed),
    .req_valid     (req_valid),
    .req_ready     (req_ready),
    .req_rest      (rest_valid),
    .req_addr      (req_addr),
    .req_bytes     (req_bytes),
    .beat_valid    (beat_valid),
    .beat_ready    (beat_ready),
    .beat_last     (beat_last),
    .info_valid    (info_valid),
    .info_passes   (info_passes),
    .info_base     (info_base),
    .cache_wr_en   (cache_wr_en),
    .cache_wr_index(cache_wr_index),
    .tag_push      (req_fire),
    .tag_room      (tag_room),
    .tag_pop       (beat_take && beat_last),
    .tag_valid     (tag_valid),
    .rest_push     (rest_push),
    .rest_room     (rest_room)
);

// clocks of the stage by step, one PERF line a tile
bind hd_rate hd_rate_perf_chk u_perf_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .job_valid    (job.valid),
    .job_ready    (job.ready),
    .done_valid   (done.valid),
    .done_ready   (done.ready),
    .step         (u_ctrl.step),
    .layer        (u_ctrl.layer),
    .sweep_go     (sweep_go),
    .impossible   (impossible),
    .fallback     (fallback),
    .sweep_running(sweep_running),
    .walk_busy    (walk_busy),
    .walk_state   (u_walk.state),
    .walk_valid   (walk_bus.valid),
    .walk_ready   (walk_bus.ready),
    .walk_op      (walk_bus.op),
    .contrib_valid(contrib_bus.valid),
    .contrib_ready(contrib_bus.ready),
    .source_active(u_source.active),
    .trial_pending(u_source.trial_pending),
    .queue_busy   (prepare_busy)
);
