// =============================================================================
// hd_mq_len.sv
// Pending pass ends and the truncation-length rule
// =============================================================================

module hd_mq_len
  import hd_pkg::*;
  import hd_mq_pkg::*;
#(
    parameter  int unsigned DEPTH = 8,
    localparam int unsigned PTR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input  logic              push_valid,
    output logic              push_ready,
    input  logic [       1:0] push_kind,
    input  logic [PASS_W-1:0] push_pass,
    input  logic [ LEN_W-1:0] push_count,
    input  logic              push_dropped,
    input  logic              push_overflow,
    output logic              quiet,

    // code bytes as they leave, and the last pass end that fits the area
    input logic             byte_valid,
    input logic [      7:0] byte_data,
    input logic [LEN_W-1:0] snap_count,
    input logic             snap_valid,

    // area stop: the byte count restarts at the stop point, then every open
    // pass closes at the stop length
    input logic              rewind_valid,
    input logic              rewind_last_ff,
    input logic              stop_valid,
    input logic [PASS_W-1:0] stop_kept,
    input logic [ LEN_W-1:0] stop_count,

    output logic       len_valid,
    input  logic       len_ready,
    output hd_mq_len_t len_data
);

  localparam logic [1:0] KIND_PASS = 2'd0;
  localparam logic [1:0] KIND_TERM = 2'd1;
  localparam logic [1:0] KIND_END = 2'd2;

  // An entry keeps its rule length as an offset from its byte count. A
  // segment end or an area stop closes a pass it keeps at most one byte below
  // the pass count, so the offset of such a pass lies between -2 and 3.
  localparam int unsigned OFFSET_W = 3;

  // The byte index is never more than four below the third byte of a pass
  // that waits for it, so the low bits of the index find that byte.
  localparam int unsigned MATCH_W = 3;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------

  logic       [   DEPTH-1:0] entry_valid;
  logic       [         1:0] entry_kind     [DEPTH];
  logic       [  PASS_W-1:0] entry_runs     [DEPTH];
  logic       [   LEN_W-1:0] entry_count    [DEPTH];
  logic       [   DEPTH-1:0] entry_closed;
  logic       [OFFSET_W-1:0] entry_offset   [DEPTH];
  logic       [   DEPTH-1:0] entry_seen;
  logic       [   DEPTH-1:0] entry_settled;
  logic       [   DEPTH-1:0] entry_dropped;
  logic       [   DEPTH-1:0] entry_stopped;
  logic       [   DEPTH-1:0] entry_overflow;

  logic       [   PTR_W-1:0] head;
  logic       [   PTR_W-1:0] tail;
  logic       [   PTR_W-1:0] last;
  logic       [     PTR_W:0] end_count;
  logic       [   LEN_W-1:0] byte_index;
  logic                      last_ff;
  logic       [   LEN_W-1:0] prev_length;
  logic       [  PASS_W-1:0] stop_kept_q;

  logic                      push;
  logic                      merge;
  logic                      append;
  logic                      pop;
  logic                      retire;
  logic                      head_ready;
  logic                      head_settled;
  logic       [   LEN_W-1:0] close_count;
  logic                      close_ff;
  logic       [  PASS_W-1:0] head_pass;
  logic                      head_dropped;
  logic                      head_stop_pass;
  logic       [OFFSET_W-1:0] close_rule;
  logic       [   LEN_W-1:0] head_rule;
  logic       [   LEN_W-1:0] rule_length;
  hd_mq_len_t                head_result;
  logic       [ MATCH_W-1:0] byte_back;
  logic       [   LEN_W-1:0] rewind_count;
  logic                      rewind_short;
  logic       [   DEPTH-1:0] byte_match;
  logic       [   DEPTH-1:0] below_snap;
  logic       [   DEPTH-1:0] rewound;
  logic                      snap_short;
  logic       [   LEN_W-1:0] snap_back;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Queue pointers
  // ---------------------------------------------------------------------------

  // Passes that end at the same byte count share one entry. Only passes
  // within three bytes of the coder wait for bytes, so a few entries are
  // enough and the coder never waits on its own future bytes.
  assign push_ready = !entry_valid[tail];
  assign push = push_valid && push_ready;
  assign last = (tail == '0) ? PTR_W'(DEPTH - 1) : tail - 1'b1;
  assign merge      = push && (push_kind == KIND_PASS) && !push_dropped && entry_valid[last] &&
      (entry_kind[last] == KIND_PASS) && !entry_closed[last] &&
      (entry_count[last] == push_count) && !(retire && head == last);
  assign append = push && !merge;
  assign quiet = (end_count == '0);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      entry_valid <= '0;
      head        <= '0;
      tail        <= '0;
      end_count   <= '0;
      byte_index  <= '0;
      last_ff     <= 1'b0;
    end else begin
      if (append) begin
        entry_valid[tail] <= 1'b1;
        tail              <= next_ptr(tail);
      end
      if (retire) begin
        entry_valid[head] <= 1'b0;
        head              <= next_ptr(head);
      end
      end_count <= end_count + (PTR_W + 1)'(append && push_kind == KIND_END) -
          (PTR_W + 1)'(retire && entry_kind[head] == KIND_END);
      if (push && push_kind == KIND_END) begin
        byte_index <= '0;
      end else if (rewind_valid) begin
        byte_index <= rewind_count;
      end else if (byte_valid) begin
        byte_index <= byte_index + 1'b1;
      end
      if (rewind_valid) begin
        last_ff <= rewind_last_ff;
      end else if (byte_valid) begin
        last_ff <= (byte_data == 8'hff);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stop_valid) begin
      stop_kept_q <= stop_kept;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry payload
  // ---------------------------------------------------------------------------

  assign close_count = stop_valid ? stop_count : push_count;
  assign close_ff    = byte_valid ? (byte_data == 8'hff) : last_ff;

  // The third byte of an entry is at index N + 2. Every compare with it is
  // made against the shared value less two, so no entry stores N + 2.
  assign byte_back    = byte_index[MATCH_W-1:0] - MATCH_W'(2);
  assign snap_short   = snap_count < LEN_W'(3);
  assign snap_back    = snap_count - LEN_W'(2);
  assign close_rule   = close_count[OFFSET_W-1:0] - OFFSET_W'(close_count > LEN_W'(1) && close_ff);

  // A rewind returns to the last snapshot, so its compare is the one that
  // settles a pass. All bytes before a segment end or an area stop have
  // reached the queue when it closes the open passes, so a pass whose third
  // byte has not been seen is one within two bytes of the end.
  assign rewind_count = snap_valid ? snap_count : '0;
  assign rewind_short = !snap_valid || (snap_count < LEN_W'(2));

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      byte_match[i] = byte_valid && !entry_closed[i] && !entry_seen[i] &&
          (entry_count[i][MATCH_W-1:0] == byte_back);
      below_snap[i] = (entry_count[i] < snap_back);
      rewound[i] = rewind_valid && (rewind_short || !below_snap[i]);
    end
  end

  // A byte is matched against every pass still waiting for it, and a segment
  // end or an area stop closes every open pass with its length.
  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (append && tail == PTR_W'(i)) begin
        entry_kind[i]     <= push_kind;
        entry_runs[i]     <= PASS_W'(1);
        entry_count[i]    <= (push_kind == KIND_END) ? LEN_W'(push_pass) : push_count;
        entry_offset[i]   <= (push_kind == KIND_PASS) ? OFFSET_W'(3) : '0;
        entry_seen[i]     <= 1'b0;
        entry_settled[i]  <= 1'b0;
        entry_closed[i]   <= (push_kind != KIND_PASS) || push_dropped;
        entry_dropped[i]  <= push_dropped;
        entry_stopped[i]  <= 1'b0;
        entry_overflow[i] <= push_overflow;
      end else begin
        if (merge && last == PTR_W'(i) && !(pop && head == PTR_W'(i))) begin
          entry_runs[i] <= entry_runs[i] + 1'b1;
        end else if (!(merge && last == PTR_W'(i)) && pop && head == PTR_W'(i)) begin
          entry_runs[i] <= entry_runs[i] - 1'b1;
        end
        // third byte out: N + 3, less one when that byte is 0xFF
        if (byte_match[i]) begin
          entry_seen[i]   <= 1'b1;
          entry_offset[i] <= (byte_data == 8'hff) ? OFFSET_W'(2) : OFFSET_W'(3);
        end
        if (rewound[i]) begin
          entry_seen[i] <= 1'b0;
        end
        entry_settled[i] <= entry_seen[i] && snap_valid && !snap_short && below_snap[i] &&
            !rewound[i];

        // a segment end shorter than N + 3 sets the length, again less one
        // when its last byte is 0xFF
        if (entry_valid[i] && !entry_closed[i] &&
            ((push && push_kind == KIND_TERM) || stop_valid)) begin
          entry_closed[i] <= 1'b1;
          if (!entry_seen[i] && !byte_match[i]) begin
            entry_offset[i] <= close_rule - entry_count[i][OFFSET_W-1:0];
          end
        end
        if (stop_valid && entry_valid[i]) begin
          entry_stopped[i] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Head resolution
  // ---------------------------------------------------------------------------

  // An open pass resolves once its third byte is out and no area stop can
  // rewrite that byte any more.
  // Passes leave in order, so the pass number of the head is counted here.
  // An end entry keeps the pass count of its block in its byte count.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      head_pass <= '0;
    end else if (pop) begin
      head_pass <= (entry_kind[head] == KIND_END) ? '0 : head_pass + 1'b1;
    end
  end

  assign head_settled = entry_settled[head];
  assign head_ready = entry_valid[head] && (entry_closed[head] || head_settled);
  assign head_dropped = entry_dropped[head] || (entry_stopped[head] && head_pass >= stop_kept_q);
  assign head_stop_pass = entry_stopped[head] && (head_pass + 1'b1 == stop_kept_q);

  assign head_rule = entry_count[head] + LEN_W'($signed(entry_offset[head]));
  assign rule_length = (head_rule < prev_length) ? prev_length : head_rule;

  always_comb begin
    head_result             = '0;
    head_result.passes      = head_pass;
    head_result.pass.pass   = head_pass;
    head_result.pass.length = rule_length;
    head_result.pass.term   = head_stop_pass;
    head_result.dropped     = head_dropped;
    case (entry_kind[head])
      KIND_TERM: begin
        head_result.pass.length = entry_count[head];
        head_result.pass.term   = 1'b1;
      end
      KIND_END: begin
        head_result.last        = 1'b1;
        head_result.passes      = PASS_W'(entry_count[head]);
        head_result.dropped     = 1'b0;
        head_result.overflow    = entry_overflow[head];
        head_result.pass.pass   = '0;
        head_result.pass.length = prev_length;
        head_result.pass.term   = 1'b0;
      end
      default: begin
        if (head_dropped) begin
          head_result.pass.length = '0;
          head_result.pass.term   = 1'b0;
        end
      end
    endcase
  end

  assign pop    = head_ready && (!len_valid || len_ready);
  assign retire = pop && !((entry_kind[head] == KIND_PASS) && (entry_runs[head] != PASS_W'(1)));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      len_valid   <= 1'b0;
      prev_length <= '0;
    end else begin
      if (pop) begin
        len_valid <= 1'b1;
      end else if (len_ready) begin
        len_valid <= 1'b0;
      end
      if (pop && entry_kind[head] == KIND_END) begin
        prev_length <= '0;
      end else if (pop && !head_result.dropped) begin
        prev_length <= head_result.pass.length;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      len_data <= head_result;
    end
  end

endmodule
