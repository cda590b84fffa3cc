// =============================================================================
// hd_bpc_pass_chk.sv
// Assertions on the lag between coding passes
// =============================================================================

// The significance pass has no pass ahead of it, so its instance leaves the lag ports unused.
/* verilator lint_off UNUSEDSIGNAL */
module hd_bpc_pass_chk
  import hd_pkg::*;
  import hd_bpc_pkg::*;
#(
    parameter hd_pass_e KIND = PASS_SIG
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           flush,
    input logic                           column_go,
    input logic                           first_plane,
    input logic             [PLANE_W-1:0] plane,
    input logic             [        7:0] stripe,
    input logic             [        7:0] column,
    input logic             [        6:0] width,
    input logic                           read_go,
    input logic                           read_next,
    input logic             [        7:0] read_group,
    input hd_bpc_progress_t               progress,
    input hd_bpc_progress_t               lead_sig,
    input hd_bpc_progress_t               lead_ref,
    input logic                           push_valid,
    input logic                           push_ready,
    input hd_sym_t                        push_sym
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // The pass ahead has finished every column up to need_column of need_stripe
  function automatic logic ahead(input hd_bpc_progress_t lead, input logic [7:0] need_stripe,
                                 input logic [7:0] need_column);
    if (lead.plane != plane) return lead.plane < plane;
    if (lead.scanned) return 1'b1;
    return (lead.stripe > need_stripe) ||
        (lead.stripe == need_stripe && lead.column >= need_column);
  endfunction

  logic [7:0] right_column;
  logic [7:0] read_stripe;
  logic [7:0] read_end;
  logic [9:0] read_span;

  assign right_column = (column + 8'd2 > 8'(width)) ? 8'(width) : column + 8'd2;
  assign read_stripe  = read_next ? stripe + 8'd1 : stripe;
  assign read_span    = {read_group, 2'b00} + 10'd4;
  assign read_end     = (read_span > 10'(width)) ? 8'(width) : read_span[7:0];

  // ---------------------------------------------------------------------------
  // Lag
  // ---------------------------------------------------------------------------

  if (KIND != PASS_SIG) begin : g_behind_sig
    a_behind_sig :
    assert property (column_go && !first_plane |-> ahead(lead_sig, stripe + 8'd1, right_column));

    // a window read, the preload of the next stripe included, obeys the lag
    a_read_behind_sig :
    assert property (read_go && !first_plane |-> ahead(lead_sig, read_stripe + 8'd1, read_end));
  end

  if (KIND == PASS_CLEAN) begin : g_behind_ref
    a_behind_ref :
    assert property (column_go && !first_plane |-> ahead(lead_ref, stripe, right_column));

    a_read_behind_ref :
    assert property (read_go && !first_plane |-> ahead(lead_ref, read_stripe, read_end));
  end

  if (KIND == PASS_SIG) begin : g_behind_own
    a_read_behind_own :
    assert property (read_go && read_stripe != '0 |-> ahead(
        progress, read_stripe - 8'd1, read_end
    ));
  end

  // ---------------------------------------------------------------------------
  // Queue push
  // ---------------------------------------------------------------------------

  a_push_hold :
  assert property (push_valid && !push_ready |=> push_valid && $stable(push_sym));

  // a queue entry keeps every field of the symbol
  a_push_packed :
  assert property (push_valid |-> queue_unpack(queue_pack(push_sym)) == push_sym);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
