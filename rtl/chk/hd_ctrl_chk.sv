// =============================================================================
// hd_ctrl_chk.sv
// Assertions of the register slave, queues and hand-off
// =============================================================================

module hd_ctrl_chk
  import hd_pkg::*;
#(
    parameter int unsigned COUNT_W = 4,
    parameter int unsigned JOBS    = 7,
    parameter int unsigned CAUSES  = 4
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      psel,
    input logic                                      penable,
    input logic                                      pwrite,
    input logic [       11:0]                        paddr,
    input logic [       31:0]                        pwdata,
    input logic                                      pready,
    input logic                                      pslverr,
    input logic                                      irq,
    input logic [ CAUSES-1:0]                        irq_status,
    input logic [ CAUSES-1:0]                        irq_enable,
    input logic                                      queue_full,
    input logic [COUNT_W-1:0]                        queue_count,
    input logic [COUNT_W-1:0]                        status_count,
    input logic [COUNT_W-1:0]                        order_count,
    input logic                                      copy_start,
    input logic                                      status_push,
    input logic                                      status_room,
    input logic                                      status_pop,
    input logic                                      status_valid,
    input logic                                      flush,
    input logic [        3:0]                        axi_idle,
    input logic [   JOBS-1:0]                        job_valid,
    input logic [   JOBS-1:0]                        job_ready,
    input logic [   JOBS-1:0][$bits(hd_token_t)-1:0] job_tok
);

  localparam int unsigned SUBMIT_CLOCKS = 130;

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !pready && !irq);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=> psel && penable && $stable(
      {paddr, pwrite, pwdata}
  ));

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  // irq is the enabled causes of one clock earlier
  logic irq_due;

  assign irq_due = |(irq_status & irq_enable);

  a_irq_registered :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> irq == $past(irq_due));

  // A submit holds the bus for the copy only, at most 130 clocks in all
  logic [7:0] wait_clocks;

  always_ff @(posedge clk) begin
    if (!rst_n || !(psel && penable) || pready) begin
      wait_clocks <= '0;
    end else if (wait_clocks != '1) begin
      wait_clocks <= wait_clocks + 8'd1;
    end
  end

  a_submit_time :
  assert property (@(posedge clk) disable iff (!rst_n) wait_clocks < 8'(SUBMIT_CLOCKS));

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= COUNT_W'(QUEUE_DEPTH));

  a_status_bound :
  assert property (@(posedge clk) disable iff (!rst_n) status_count <= COUNT_W'(QUEUE_DEPTH));

  a_order_within_queue :
  assert property (@(posedge clk) disable iff (!rst_n) order_count <= queue_count);

  a_copy_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) copy_start |-> !queue_full);

  a_status_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) status_push |-> status_room);

  a_pop_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) status_pop |-> status_valid || status_push);

  // ---------------------------------------------------------------------------
  // Hand-off and abort
  // ---------------------------------------------------------------------------

  for (genvar j = 0; j < JOBS; j++) begin : g_job
    a_offer_held :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
        job_valid[j] && !job_ready[j] |=> job_valid[j] && $stable(
        job_tok[j]
    ));

    a_no_offer_in_flush :
    assert property (@(posedge clk) disable iff (!rst_n) flush |-> !job_valid[j]);
  end

  a_flush_until_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(flush) |-> $past(axi_idle) == 4'hF);

  // The same rule as one clocked expression, the form the proof flow reads
  logic       flush_q;
  logic [3:0] idle_q;

  always_ff @(posedge clk) begin
    flush_q <= rst_n && flush;
    idle_q  <= axi_idle;
  end

  a_flush_until_idle_f :
  assert property (@(posedge clk) !rst_n || !flush_q || flush || idle_q == 4'hF);

endmodule
