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
    .code_addr  (code_addr),
    .table_addr (table_addr),
    .table_take (table_valid && table_ready),
    .table_strb (table_data.strb),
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

bind hd_lane hd_lane_perf_chk #(
    .LANE_ID(LANE_ID)
) u_hd_lane_perf_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .busy         (ctl.busy),
    .mq_active    (ctl.mq_active),
    .sym_valid    (symbols.valid),
    .sym_ready    (symbols.ready),
    .blk_state    (u_bpc.state),
    .drain_sel    (u_bpc.drain_sel),
    .drain_plane  (u_bpc.drain_plane),
    .drain_active (u_bpc.drain_active),
    .engine_state ({u_bpc.g_pass[2].u_pass.state, u_bpc.g_pass[1].u_pass.state,
                    u_bpc.g_pass[0].u_pass.state}),
    .engine_plane ({u_bpc.g_pass[2].u_pass.plane, u_bpc.g_pass[1].u_pass.plane,
                    u_bpc.g_pass[0].u_pass.plane}),
    .rd_req       (u_bpc.rd_req),
    .rd_grant     (u_bpc.rd_grant),
    .load_waiting ({|{u_bpc.g_pass[2].u_pass.load_pending, u_bpc.g_pass[2].u_pass.preload_pending},
                    |{u_bpc.g_pass[1].u_pass.load_pending, u_bpc.g_pass[1].u_pass.preload_pending},
                    |{u_bpc.g_pass[0].u_pass.load_pending, u_bpc.g_pass[0].u_pass.preload_pending}}),
    .load_inflight({|{u_bpc.g_pass[2].u_pass.load_inflight, u_bpc.g_pass[2].u_pass.preload_inflight},
                    |{u_bpc.g_pass[1].u_pass.load_inflight, u_bpc.g_pass[1].u_pass.preload_inflight},
                    |{u_bpc.g_pass[0].u_pass.load_inflight, u_bpc.g_pass[0].u_pass.preload_inflight}}),
    .emitting     ({u_bpc.g_pass[2].u_pass.push_column, u_bpc.g_pass[1].u_pass.push_column,
                    u_bpc.g_pass[0].u_pass.push_column}),
    .column_go    ({u_bpc.g_pass[2].u_pass.column_go, u_bpc.g_pass[1].u_pass.column_go,
                    u_bpc.g_pass[0].u_pass.column_go}),
    .push_valid   (u_bpc.push_valid),
    .push_ready   (u_bpc.push_ready)
);
