// =============================================================================
// hd_ram_banked_chk.sv
// Assertions on a parity-banked one-port memory
// =============================================================================

module hd_ram_banked_chk (
    input logic clk,
    input logic rst_n,
    input logic overflow,
    input logic deferred
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // a write never finds its bank's queue full
  a_queue_room :
  assert property (!overflow);

  // a read and a write met one bank
  c_deferred :
  cover property (deferred);

endmodule
