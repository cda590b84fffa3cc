// =============================================================================
// hd_t2_fill_chk.sv
// Assertions on the packet stage's fill record memory
// =============================================================================

module hd_t2_fill_chk (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic rewind,
    input logic clear,
    input logic write
);

  logic run;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      run <= 1'b0;
    end else if (clear) begin
      run <= 1'b0;
    end else if (rewind) begin
      run <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  // The head is read in every clock without a write, so no record is written
  // from the clock before a run starts until its end.
  a_write_outside_run :
  assert property (!(write && (run || rewind)));
  a_rewind_after_write :
  assert property (rewind |-> !$past(write));

endmodule
