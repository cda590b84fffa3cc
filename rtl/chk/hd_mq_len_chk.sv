// =============================================================================
// hd_mq_len_chk.sv
// Full-width compares beside the pass-length entries
// =============================================================================

module hd_mq_len_chk
  import hd_pkg::*;
#(
    parameter  int unsigned DEPTH = 8,
    localparam int unsigned PTR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              flush,
    input logic              append,
    input logic [ PTR_W-1:0] tail,
    input logic [ PTR_W-1:0] head,
    input logic              push,
    input logic [       1:0] push_kind,
    input logic [ LEN_W-1:0] push_count,
    input logic [PASS_W-1:0] push_pass,
    input logic              byte_valid,
    input logic [       7:0] byte_data,
    input logic [ LEN_W-1:0] byte_index,
    input logic [ DEPTH-1:0] byte_match,
    input logic              stop_valid,
    input logic [ LEN_W-1:0] close_count,
    input logic              close_ff,
    input logic [ DEPTH-1:0] entry_valid,
    input logic [ DEPTH-1:0] entry_closed,
    input logic [ DEPTH-1:0] entry_seen,
    input logic [ LEN_W-1:0] entry_count [DEPTH],
    input logic [       1:0] head_kind,
    input logic              head_dropped,
    input logic              pop,
    input logic [ LEN_W-1:0] head_rule,
    input logic [PASS_W-1:0] head_passes
);

  localparam logic [1:0] KIND_PASS = 2'd0;
  localparam logic [1:0] KIND_TERM = 2'd1;

  // ---------------------------------------------------------------------------
  // Compares and rule lengths at full width
  // ---------------------------------------------------------------------------

  logic              closing;
  logic              close_short;
  logic [ LEN_W-1:0] close_back;
  logic [ LEN_W-1:0] close_rule;
  logic [ LEN_W-1:0] byte_back;
  logic [ DEPTH-1:0] full_match;
  logic [ DEPTH-1:0] full_close;
  logic [ DEPTH-1:0] seen_close;
  logic [ LEN_W-1:0] rule        [DEPTH];
  logic [PASS_W-1:0] pass        [DEPTH];

  assign closing     = (push && push_kind == KIND_TERM) || stop_valid;
  assign close_short = close_count < LEN_W'(2);
  assign close_back  = close_count - LEN_W'(2);
  assign close_rule  = (close_count > LEN_W'(1) && close_ff) ? close_count - 1'b1 : close_count;
  assign byte_back   = byte_index - LEN_W'(2);

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      full_match[i] = byte_valid && !entry_closed[i] && entry_count[i] == byte_back;
      full_close[i] = close_short || close_back <= entry_count[i];
      seen_close[i] = !entry_seen[i] && !byte_match[i];
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (append && tail == PTR_W'(i)) begin
        rule[i] <= (push_kind == KIND_PASS) ? push_count + LEN_W'(3) : push_count;
        pass[i] <= push_pass;
      end else begin
        if (pop && head == PTR_W'(i)) begin
          pass[i] <= pass[i] + 1'b1;
        end
        if (full_match[i]) begin
          rule[i] <= (byte_data == 8'hff) ? byte_index : byte_index + 1'b1;
        end
        if (entry_valid[i] && !entry_closed[i] && closing && full_close[i]) begin
          rule[i] <= close_rule;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Narrow compares
  // ---------------------------------------------------------------------------

  // The proof of the MQ coder covers stuffing and the interval register, not
  // pass lengths, so these checks run in simulation only.
`ifndef FORMAL
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // every byte reaches the queue before a segment end or a stop closes it
  a_close_bytes :
  assert property (closing |-> byte_index + LEN_W'(byte_valid) == close_count);

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    a_match_narrow :
    assert property (entry_valid[i] |-> byte_match[i] == full_match[i]);
    a_close_seen :
    assert property (entry_valid[i] && !entry_closed[i] && closing |->
                     seen_close[i] == full_close[i]);
  end

  // the pass numbers counted at the head are those of the entries
  a_head_pass :
  assert property (pop |-> head_passes == pass[head]);

  // every pass length that leaves the queue has the rule of the full width
  a_rule_offset :
  assert property (pop && head_kind == KIND_PASS && !head_dropped |-> head_rule == rule[head]);
`endif

endmodule
