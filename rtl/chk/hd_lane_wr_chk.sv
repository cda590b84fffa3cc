// =============================================================================
// hd_lane_wr_chk.sv
// Assertions on the lane writer's AXI channels
// =============================================================================

module hd_lane_wr_chk
  import hd_pkg::*;
#(
    parameter int unsigned OUTSTANDING = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  flush,
    input logic                  awvalid,
    input logic                  awready,
    input logic [    ADDR_W-1:0] awaddr,
    input logic [           7:0] awlen,
    input logic                  wvalid,
    input logic                  wready,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic [AXI_STRB_W-1:0] wstrb,
    input logic                  wlast,
    input logic                  bvalid,
    input logic                  bready,
    input logic                  bursts_sent,
    input logic [           3:0] outstanding,
    input logic                  beat_push,
    input logic                  beat_room,
    input logic                  burst_push,
    input logic                  burst_room,
    input logic                  done,
    input logic                  mark_valid,
    input logic                  mark_push,
    input logic                  mark_room,
    input logic                  start,
    input logic [    ADDR_W-1:0] code_addr,
    input logic [    ADDR_W-1:0] table_addr,
    input logic                  table_take,
    input logic [AXI_STRB_W-1:0] table_strb,
    input logic                  block_room,
    input logic [           5:0] queued,
    input logic [           5:0] retired
);

  logic page_cross;

  // the burst's last beat falls into the next 4 KB page
  assign page_cross = ({1'b0, awaddr[11:4]} + 9'(awlen[3:0])) > 9'h0ff;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Channel handshakes, also during a flush
  // ---------------------------------------------------------------------------

  a_aw_hold :
  assert property (awvalid && !awready |=> awvalid && $stable({awaddr, awlen}));
  a_w_hold :
  assert property (wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}));
  a_b_ready :
  assert property (bvalid |-> bready);

  // ---------------------------------------------------------------------------
  // Burst shape and order
  // ---------------------------------------------------------------------------

  a_aw_shape :
  assert property (awvalid |-> awaddr[3:0] == 4'h0 && awlen <= 8'd15 && !page_cross);
  a_w_after_aw :
  assert property (wvalid |-> bursts_sent);
  a_outstanding :
  assert property (outstanding <= 4'(OUTSTANDING));

  // ---------------------------------------------------------------------------
  // Buffers and completion
  // ---------------------------------------------------------------------------

  a_beat_room :
  assert property (disable iff (!rst_n || flush) beat_push |-> beat_room);
  a_burst_room :
  assert property (disable iff (!rst_n || flush) burst_push |-> burst_room);
  a_block_room :
  assert property (start |-> block_room);
  // the writer keeps beat addresses and one run of strobes a beat
  a_block_aligned :
  assert property (start |-> code_addr[3:0] == 4'h0 && table_addr[3:0] == 4'h0);
  a_table_strobes :
  assert property (table_take |-> table_strb[0] && (table_strb & (table_strb + 1'b1)) == '0);
  a_mark_room :
  assert property (mark_push |-> mark_room);
  a_done_marked :
  assert property (done |-> mark_valid);

  // Bursts queued and not yet answered stay within the burst queue and the
  // outstanding limit, so the six-bit counts compare without wrapping.
  a_tally_bound :
  assert property (disable iff (!rst_n) 6'(queued - retired) <= 6'(OUTSTANDING + 2));

endmodule
