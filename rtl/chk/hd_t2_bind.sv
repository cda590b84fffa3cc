// =============================================================================
// hd_t2_bind.sv
// Binds the packet stage assertions
// =============================================================================

bind hd_t2 hd_t2_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .arvalid     (axi.arvalid),
    .arready     (axi.arready),
    .araddr      (axi.araddr),
    .arlen       (axi.arlen),
    .rvalid      (axi.rvalid),
    .rready      (axi.rready),
    .beats_ready (u_engine.u_reads.r_body ? u_engine.u_reads.u_body.r_room :
                                            u_engine.u_reads.u_fetch.r_room),
    .pkt_valid   (pkt.valid),
    .pkt_ready   (pkt.ready),
    .pkt_data    (pkt.data),
    .pkt_count   (pkt.count),
    .start       (start),
    .job_tok     (job.tok),
    .alloc_tok   (held_tok),
    .alloc_valid (alloc.valid),
    .alloc_ready (alloc.ready),
    .finishing   (running && plan_sent && engine_seen && !engine_busy),
    .engine_busy (engine_busy),
    .every_pass  (held_every),
    .threshold   (held_threshold),
    .dry_parts   (held_parts),
    .dry_bytes   (held_bytes),
    .real_parts  (real_parts),
    .real_bytes  (real_bytes),
    .fill_valid  (alloc.fill_valid),
    .fill_ready  (alloc.fill_ready),
    .fill_layer  (alloc.fill_layer),
    .fill_left   (fill_left),
    .fill_overrun(fill_overrun),
    .step_valid  (u_engine.step_contrib_valid),
    .step_turn   (u_engine.step_turn),
    .item_valid  (u_engine.item_valid),
    .item_ready  (u_engine.item_ready),
    .item        (u_engine.item),
    .load_valid  (u_engine.summary_valid),
    .load_passes (u_engine.summary.passes),
    .load_length (u_engine.summary.length),
    .table_stride(u_engine.layout_q.table_stride),
    .queue_push  (u_engine.u_ahead.s2_go),
    .queue_state (u_engine.u_ahead.queue_in.blk),
    .coder_take  (u_engine.contrib.valid && u_engine.contrib.ready),
    .coder_op    (u_engine.contrib.op),
    .coder_packet(u_engine.contrib.packet)
);

bind hd_t2_fetch hd_t2_fetch_chk #(
    .REQUESTS(REQUESTS),
    .BYTES_W (BYTES_W)
) u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .req_valid  (req_valid),
    .req_ready  (req_ready),
    .req_bytes  (req_bytes),
    .ar_take    (ar_take),
    .out_take   (out_take),
    .req_held   (req_held),
    .req_waiting(req_waiting)
);

bind hd_t2_coder hd_t2_coder_chk #(
    .PAYLOAD_RAM(PAYLOAD_RAM),
    .PAYLOAD_W  ($bits(ring_in))
) u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .in_valid (in.valid),
    .in_ready (in.ready),
    .in_op    (in.op),
    .in_first (in.first),
    .in_new_passes(in.new_passes),
    .in_lblock(in.lblock),
    .in_lblock_need(in.lblock_need),
    .in_seg_count(in.seg_count),
    .in_seg_length(in.seg_length),
    .band_top (top),
    .addr_next(addr_next),
    .tree_busy(tree_busy),
    .out_valid(out.valid),
    .out_ready(out.ready),
    .out_data (out.data),
    .out_count(out.count),
    .idle     (out.idle),
    .advance  (advance),
    .leaf_valid(stage_valid[0]),
    .ring_in  (ring_in),
    .leaf_payload(leaf_payload)
);

bind hd_t2_iter hd_t2_iter_chk u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .restart   (start_pre || start_pkt),
    .searching (search inside {SR_OUTER, SR_FIRST_Y, SR_ROW, SR_ROW_STEP, SR_FIRST_X, SR_POS,
                               SR_PICK}),
    .cand_valid(cand_valid),
    .grid_read (state inside {IT_POS_PREC, IT_POS_INDEX}),
    .grid_fresh(res_fresh),
    .pos_valid (search inside {SR_POS, SR_PICK}),
    .pos_inside(pos_x >= job.tx0 && pos_x < job.tx1 && pos_y >= job.ty0 && pos_y < job.ty1)
);

// clocks of the real run by cause, one PERF line a tile
bind hd_t2_engine hd_t2_perf_chk u_perf_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .start      (start && state == ST_IDLE),
    .busy       (busy),
    .packet_done(hdr.done),
    .block_step (item_valid && item_ready && item.step.kind == WK_BLOCK),
    .coder_op   (contrib.valid && contrib.ready),
    .body_beat  (u_output.body_turn && out_valid && out_ready),
    .header_beat(!u_output.body_turn && out_valid && out_ready),
    .entry_beat (step_take && fetch_valid),
    .setup      (state == ST_SETUP || (state == ST_RUN && pre)),
    .tail       (state inside {ST_PARTS, ST_CLEAN}),
    .out_fire   (out_valid && out_ready),
    .out_stall  (out_valid && !out_ready),
    .body_wait  (u_output.body_turn),
    .fetch_wait (item_valid && item.read && !fetch_valid),
    .coder_wait (contrib.valid && !contrib.ready),
    .iter_wait  (!step_valid && !item_valid && !u_hdr.tree_busy)
);
