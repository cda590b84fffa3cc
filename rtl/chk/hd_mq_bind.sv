// =============================================================================
// hd_mq_bind.sv
// Binds the MQ coder checkers
// =============================================================================

bind hd_mq hd_mq_chk u_hd_mq_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .a_reg     (a_reg),
    .sym_valid (sym.valid),
    .sym_ready (sym.ready),
    .sym_op    (sym.sym.op),
    .mq_active (mq_active),
    .byte_valid(byte_valid),
    .byte_ready(byte_ready),
    .byte_data (byte_data),
    .len_valid (len_valid),
    .len_ready (len_ready),
    .len_data  (len_data)
);

bind hd_mq_code hd_mq_code_chk u_hd_mq_code_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .ct           (coder.ct),
    .raw_segment  (coder.raw),
    .step_raw     (cd_step && cd_state == CD_RUN && cd_op == SYM_RAW),
    .step_cx      (cd_step && cd_state == CD_RUN && cd_op == SYM_CX),
    .rolling      (rolling),
    .overflow_now (overflow_now),
    .emit_valid   (emit_valid),
    .emit_value   (emit_value),
    .emitted      (emitted),
    .code_area    (code_area),
    .block_end    (pend_push && pend_kind == 2'd2),
    .rewind       (rewind),
    .pend_push    (pend_push),
    .pend_ready   (pend_ready),
    .fifo_in_valid(fifo_in_valid),
    .fifo_in_ready(fifo_in_ready)
);

bind hd_mq_len hd_mq_len_chk #(
    .DEPTH(DEPTH)
) u_hd_mq_len_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .append      (append),
    .tail        (tail),
    .head        (head),
    .push        (push),
    .push_kind   (push_kind),
    .push_count  (push_count),
    .push_pass   (push_pass),
    .byte_valid  (byte_valid),
    .byte_data   (byte_data),
    .byte_index  (byte_index),
    .byte_match  (byte_match),
    .stop_valid  (stop_valid),
    .close_count (close_count),
    .close_ff    (close_ff),
    .entry_valid (entry_valid),
    .entry_closed(entry_closed),
    .entry_seen  (entry_seen),
    .entry_count (entry_count),
    .head_kind   (entry_kind[head]),
    .head_dropped(head_dropped),
    .pop         (pop),
    .head_rule   (head_rule),
    .head_passes (head_result.passes)
);
