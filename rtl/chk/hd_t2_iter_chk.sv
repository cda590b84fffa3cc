// =============================================================================
// hd_t2_iter_chk.sv
// Assertions on the packet iterator's position search
// =============================================================================

module hd_t2_iter_chk (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic restart,
    input logic searching,
    input logic cand_valid,
    input logic grid_read,
    input logic grid_fresh,
    input logic pos_valid,
    input logic pos_inside
);

  // Clocks of a running search without a candidate. The outer loop moves in
  // two clocks, a row starts in four and a pick takes one, so even after
  // five resolutions of RPCL without precincts the next candidate comes
  // within 17 clocks.
  localparam int unsigned GAP_MAX = 17;

  logic [4:0] gap;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || restart) begin
      gap <= '0;
    end else if (searching && !cand_valid) begin
      gap <= gap + 1'b1;
    end else begin
      gap <= '0;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  a_search_bound :
  assert property (gap <= 5'(GAP_MAX));

  // the precinct index is formed from the grid of the pair taken
  a_grid_fresh :
  assert property (grid_read |-> grid_fresh);

  // a searched position never leaves the tile, even at the end of the grid
  a_position_inside :
  assert property (pos_valid |-> pos_inside);

endmodule
