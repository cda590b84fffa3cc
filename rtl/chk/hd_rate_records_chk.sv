// =============================================================================
// hd_rate_records_chk.sv
// Assertions on the rate stage's fill record memory
// =============================================================================

module hd_rate_records_chk
  import hd_pkg::*;
#(
    parameter int unsigned STORED_LEN_W = 15
) (
    input logic             clk,
    input logic             rst_n,
    input logic             flush,
    input logic             read,
    input logic             write,
    input logic             record,
    input logic [LEN_W-1:0] bytes
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  // the offer never reads while the commit sweep writes the one port
  a_port_shared :
  assert property (!(read && write));

  // every byte count keeps all of its bits
  a_bytes_stored :
  assert property (record |-> (bytes >> STORED_LEN_W) == '0);

endmodule
