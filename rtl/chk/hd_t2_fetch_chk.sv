// =============================================================================
// hd_t2_fetch_chk.sv
// Assertions on the port B byte-range reader's requests
// =============================================================================

module hd_t2_fetch_chk
  import hd_pkg::*;
#(
    parameter  int unsigned REQUESTS = 8,
    parameter  int unsigned BYTES_W  = LEN_W,
    localparam int unsigned RCNT_W   = $clog2(REQUESTS + 1)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              flush,
    input logic              req_valid,
    input logic              req_ready,
    input logic [ LEN_W-1:0] req_bytes,
    input logic              ar_take,
    input logic              out_take,
    input logic [RCNT_W-1:0] req_held,
    input logic [RCNT_W-1:0] req_waiting
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  // requests
  a_req_hold :
  assert property (req_valid && !req_ready |=> req_valid);
  a_req_bytes :
  assert property (req_valid && req_ready |-> (req_bytes >> BYTES_W) == '0);

  // request store
  a_held_bound :
  assert property (req_held <= RCNT_W'(REQUESTS));
  a_waiting_held :
  assert property (req_waiting <= req_held);
  a_ar_taken :
  assert property (ar_take |-> req_waiting != '0);

  // A request is retired only after, or in the clock in which, the address
  // side takes it, so its word is never written again before that.
  a_out_behind :
  assert property (out_take |-> req_held > req_waiting || ar_take);

endmodule
