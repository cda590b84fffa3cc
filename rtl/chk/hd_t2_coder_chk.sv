// =============================================================================
// hd_t2_coder_chk.sv
// Assertions on the packet header coder
// =============================================================================

module hd_t2_coder_chk
  import hd_pkg::*;
  import hd_t2_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          flush,
    input logic                          in_valid,
    input logic                          in_ready,
    input hd_coder_op_e                  in_op,
    input logic                          tree_busy,
    input logic                          clearing,
    input logic                          out_valid,
    input logic                          out_ready,
    input logic         [AXI_DATA_W-1:0] out_data,
    input logic         [           4:0] out_count,
    input logic                          idle
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------

  a_in_hold :
  assert property (in_valid && !in_ready |=> in_valid && $stable(in_op));

  a_out_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ) && $stable(
      out_count
  ));

  a_out_count :
  assert property (out_valid |-> out_count != '0 && out_count <= 5'd16);

  // a clear or a new trial never meets a tree operation in flight
  a_clear_alone :
  assert property (in_valid && in_ready && in_op == COP_CLEAR |-> !tree_busy);
  a_trial_drained :
  assert property (in_valid && in_ready && in_op == COP_TRIAL |-> !tree_busy);

  a_idle_quiet :
  assert property (idle |-> !out_valid && !clearing);

  a_clear_blocks :
  assert property (clearing |-> !in_ready);

  // ---------------------------------------------------------------------------
  // Stuffing over the header byte stream
  // ---------------------------------------------------------------------------

  // Bytes after 0xFF carry a zero in their top bit. An SOP beat is taken as
  // a whole, because its Nsop field may hold any value, and the second byte
  // of EPH is skipped by its value.
  logic       last_ff;
  logic       sop_beat;
  logic       beat_ok;
  logic       beat_last_ff;
  logic [7:0] previous;

  assign sop_beat = out_count == 5'd6 && out_data[15:0] == 16'h91ff;

  always_comb begin
    beat_ok  = 1'b1;
    previous = last_ff ? 8'hff : 8'h00;
    for (int i = 0; i < 16; i++) begin
      if (i < int'(out_count)) begin
        if (previous == 8'hff && out_data[8*i+:8] > 8'h8f && out_data[8*i+:8] != 8'h92) begin
          beat_ok = 1'b0;
        end
        previous = out_data[8*i+:8];
      end
    end
    beat_last_ff = previous == 8'hff;
    if (sop_beat) begin
      beat_ok      = 1'b1;
      beat_last_ff = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      last_ff <= 1'b0;
    end else if (out_valid && out_ready) begin
      last_ff <= beat_last_ff;
    end
  end

  a_stuffing :
  assert property (out_valid |-> beat_ok);

endmodule
