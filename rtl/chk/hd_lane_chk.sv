// =============================================================================
// hd_lane_chk.sv
// Assertions on block ownership in one lane
// =============================================================================

module hd_lane_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic       start_take,
    input logic       owner_room,
    input logic [1:0] owner_count,
    input logic       totals_push,
    input logic       totals_room,
    input logic [1:0] totals_count,
    input logic [1:0] written_count,
    input logic       written,
    input logic       done_valid,
    input logic       done_take,
    input logic       hull_ready
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // ---------------------------------------------------------------------------
  // Ownership queues
  // ---------------------------------------------------------------------------

  a_owner_room :
  assert property (start_take |-> owner_room);
  a_totals_room :
  assert property (totals_push |-> totals_room);
  a_totals_owned :
  assert property (totals_count <= owner_count);
  a_written_totals :
  assert property (written_count <= totals_count);

  // ---------------------------------------------------------------------------
  // Start and completion
  // ---------------------------------------------------------------------------

  a_start_hull :
  assert property (start_take |-> hull_ready);
  a_written_owned :
  assert property (written |-> owner_count > written_count);
  a_done_hold :
  assert property (done_valid && !done_take |=> done_valid);

endmodule
