// =============================================================================
// hd_ctrl_bind.sv
// Binds the hd_ctrl checker
// =============================================================================

bind hd_ctrl hd_ctrl_chk #(
    .COUNT_W(hd_ctrl_pkg::COUNT_W),
    .JOBS   (7),
    .CAUSES (hd_ctrl_pkg::IRQ_CAUSES)
) u_ctrl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(apb.psel),
    .penable(apb.penable),
    .pwrite(apb.pwrite),
    .paddr(apb.paddr),
    .pwdata(apb.pwdata),
    .pready(apb.pready),
    .pslverr(apb.pslverr),
    .irq(irq),
    .irq_status(u_regs.irq_status),
    .irq_enable(u_regs.irq_enable),
    .queue_full(queue_full),
    .queue_count(queue_count),
    .status_count(status_count),
    .order_count(u_queue.order_count),
    .copy_start(copy_start),
    .status_push(status_push),
    .status_room(status_room),
    .status_pop(status_pop),
    .status_valid(status_valid),
    .flush(flush),
    .axi_idle(axi_idle),
    .job_valid({
      job_cs.valid,
      job_t2.valid,
      job_rate.valid,
      job_sched.valid,
      job_quant.valid,
      job_dwt.valid,
      job_ingest.valid
    }),
    .job_ready({
      job_cs.ready,
      job_t2.ready,
      job_rate.ready,
      job_sched.ready,
      job_quant.ready,
      job_dwt.ready,
      job_ingest.ready
    }),
    .job_tok({
      job_cs.tok,
      job_t2.tok,
      job_rate.tok,
      job_sched.tok,
      job_quant.tok,
      job_dwt.tok,
      job_ingest.tok
    })
);
