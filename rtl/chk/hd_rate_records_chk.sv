// =============================================================================
// hd_rate_records_chk.sv
// Assertions on the rate stage's fill record memory
// =============================================================================

module hd_rate_records_chk (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic read,
    input logic write
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  // the offer never reads while the commit sweep writes the one port
  a_port_shared :
  assert property (!(read && write));

endmodule
