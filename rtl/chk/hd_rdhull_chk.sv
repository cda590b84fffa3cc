// =============================================================================
// hd_rdhull_chk.sv
// Assertions on pass pairing, hull order and table stream
// =============================================================================

module hd_rdhull_chk
  import hd_pkg::*;
  import hd_mq_pkg::*;
#(
    parameter int unsigned DEPTH = PASSES_MAX
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             flush,
    input logic                             take,
    input logic           [       PASS_W:0] dist_count,
    input logic                             push,
    input logic                             top_valid,
    input logic           [    SLOPE_W-1:0] top_slope,
    input logic           [    SLOPE_W-1:0] new_slope,
    input logic           [$clog2(DEPTH):0] stack_size,
    input logic           [            3:0] hull_requests,
    input logic                             dist_valid,
    input logic                             dist_ready,
    input logic           [     PASS_W-1:0] dist_pass,
    input logic                             len_last,
    input logic           [     PASS_W-1:0] len_pass,
    input logic                             table_valid,
    input logic                             table_ready,
    input hd_table_line_t                   table_line
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // ---------------------------------------------------------------------------
  // Pass pairing
  // ---------------------------------------------------------------------------

  a_dist_order :
  assert property (dist_valid && dist_ready |-> dist_pass == PASS_W'(dist_count));
  a_dist_room :
  assert property (dist_valid && dist_ready |-> dist_count < ($clog2(DEPTH) + 1)'(DEPTH));
  a_hull_ram_one :
  assert property ($onehot0(hull_requests));
  a_len_after_dist :
  assert property (take && !len_last |-> dist_count > (PASS_W + 1)'(len_pass));

  // ---------------------------------------------------------------------------
  // Hull order
  // ---------------------------------------------------------------------------

  a_slope_order :
  assert property (push && top_valid |-> new_slope < top_slope);
  a_stack_bound :
  assert property (stack_size <= ($clog2(DEPTH) + 1)'(DEPTH));

  // ---------------------------------------------------------------------------
  // Table stream
  // ---------------------------------------------------------------------------

  a_table_hold :
  assert property (table_valid && !table_ready |=> table_valid && $stable(table_line));

endmodule
