// =============================================================================
// hd_rate_load_chk.sv
// Assertions on the rate stage's pass-table loader
// =============================================================================

module hd_rate_load_chk
  import hd_pkg::*;
#(
    parameter int unsigned ENTRIES = 8192,
    parameter int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          flush,
    input logic                          start,
    input logic                          busy,
    input hd_slot_layout_t               layout,
    input logic                          streamed,
    input logic                          req_valid,
    input logic                          req_ready,
    input logic                          req_rest,
    input logic            [ ADDR_W-1:0] req_addr,
    input logic            [  LEN_W-1:0] req_bytes,
    input logic                          beat_valid,
    input logic                          beat_ready,
    input logic                          beat_last,
    input logic                          info_valid,
    input logic            [ PASS_W-1:0] info_passes,
    input logic            [  INDEX_W:0] info_base,
    input logic            [        1:0] cache_wr_en,
    input logic            [INDEX_W-1:0] cache_wr_index,
    input logic                          tag_push,
    input logic                          tag_room,
    input logic                          tag_pop,
    input logic                          tag_valid,
    input logic                          rest_push,
    input logic                          rest_room
);

  localparam int unsigned QUEUE = 16;
  localparam int unsigned QUEUE_W = $clog2(QUEUE);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  // ---------------------------------------------------------------------------
  // Shadow of the tile's tables
  // ---------------------------------------------------------------------------

  // Each request is queued with the table region it may read: the head
  // bytes of a head, and for a rest the block's entries after its head.
  typedef struct packed {
    logic        rest;
    logic [63:0] head_bytes;
    logic [63:0] first;
    logic [63:0] passes;
  } request_t;

  // a block whose summary has arrived and whose rest is still owed
  typedef struct packed {
    logic [63:0] from;
    logic [63:0] to;
    logic [63:0] first;
    logic [63:0] passes;
  } owed_t;

  // only the table stride of the layout is read
  /* verilator lint_off UNUSEDSIGNAL */
  hd_slot_layout_t             layout_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [     63:0] head_start;
  logic            [     63:0] summary_start;
  request_t                    requests      [QUEUE];
  logic            [QUEUE_W:0] requests_in;
  logic            [QUEUE_W:0] requests_out;
  owed_t                       owed          [QUEUE];
  logic            [QUEUE_W:0] owed_in;
  logic            [QUEUE_W:0] owed_out;
  logic            [     63:0] block_first;
  logic            [     63:0] block_passes;
  logic                        beat_first;

  logic                        req_fire;
  logic                        beat_take;
  request_t                    front;
  owed_t                       owed_front;
  logic                        owed_any;
  logic            [     63:0] rest_from;
  logic            [     63:0] rest_to;
  logic            [     63:0] region_first;
  logic            [     63:0] region_passes;

  assign req_fire      = req_valid && req_ready;
  assign beat_take     = beat_valid && beat_ready;
  assign front         = requests[requests_out[QUEUE_W-1:0]];
  assign owed_front    = owed[owed_out[QUEUE_W-1:0]];
  assign owed_any      = owed_in != owed_out;

  // rest of the block whose summary arrives in this clock
  assign rest_from     = summary_start + front.head_bytes;
  assign rest_to       = summary_start + 64'd16 + 64'(info_passes) * 64'd8;

  // entries that the beat in hand may write
  assign region_first  = (front.rest && beat_first) ? front.first : block_first;
  assign region_passes = (front.rest && beat_first) ? front.passes : block_passes;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      layout_q      <= '0;
      head_start    <= '0;
      summary_start <= '0;
      requests_in   <= '0;
      requests_out  <= '0;
      owed_in       <= '0;
      owed_out      <= '0;
      block_first   <= '0;
      block_passes  <= '0;
      beat_first    <= 1'b1;
    end else begin
      if (start && !busy) begin
        layout_q      <= layout;
        head_start    <= 64'(layout.table_base);
        summary_start <= 64'(layout.table_base);
        beat_first    <= 1'b1;
      end

      if (req_fire) begin
        requests[requests_in[QUEUE_W-1:0]] <= '{
            rest: req_rest,
            head_bytes: 64'(req_bytes),
            first: req_rest ? owed_front.first : 64'd0,
            passes: req_rest ? owed_front.passes : 64'd0
        };
        requests_in <= requests_in + 1'b1;
        if (req_rest) begin
          owed_out <= owed_out + 1'b1;
        end else begin
          head_start <= head_start + 64'(layout_q.table_stride);
        end
      end

      if (info_valid) begin
        summary_start <= summary_start + 64'(layout_q.table_stride);
        block_first   <= 64'(info_base);
        block_passes  <= 64'(info_passes);
        if (rest_to > rest_from && !streamed && 64'(info_base) + 64'(info_passes) <= 64'(ENTRIES))
        begin
          owed[owed_in[QUEUE_W-1:0]] <= '{
              from : rest_from,
              to: rest_to,
              first: 64'(info_base) + (front.head_bytes >> 3) - 64'd2,
              passes: 64'(info_passes) - ((front.head_bytes >> 3) - 64'd2)
          };
          owed_in <= owed_in + 1'b1;
        end
      end

      if (beat_take) begin
        beat_first <= beat_last;
        if (front.rest && beat_first) begin
          block_first  <= front.first;
          block_passes <= front.passes;
        end
        if (beat_last) begin
          requests_out <= requests_out + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  // A head starts at its block's table and stays inside it.
  a_head_region :
  assert property (req_valid && !req_rest |->
                   64'(req_addr) == head_start && req_bytes >= LEN_W'(16) &&
                   req_bytes <= LEN_W'(layout_q.table_stride));

  // A rest is asked for only after its block's summary, and reads exactly
  // the entries that the head did not hold.
  a_rest_after_summary :
  assert property (req_valid && req_rest |-> owed_any);
  a_rest_region :
  assert property (req_valid && req_rest && owed_any |->
                   64'(req_addr) == owed_front.from &&
                   64'(req_addr) + 64'(req_bytes) == owed_front.to);

  // no rest is owed when the load ends
  a_rest_none_left :
  assert property ($fell(busy) |-> !owed_any);

  // ---------------------------------------------------------------------------
  // Pass cache writes
  // ---------------------------------------------------------------------------

  a_summary_unwritten :
  assert property (info_valid |-> cache_wr_en == '0);
  a_write_pair :
  assert property (cache_wr_en[1] |-> cache_wr_en[0]);
  a_write_region :
  assert property (cache_wr_en[0] |->
                   64'(cache_wr_index) >= region_first &&
                   64'(cache_wr_index) + 64'(cache_wr_en[1]) < region_first + region_passes);
  a_write_cached :
  assert property (cache_wr_en[0] |-> !streamed);

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------

  a_tag_overflow :
  assert property (tag_push |-> tag_room);
  a_tag_underflow :
  assert property (tag_pop |-> tag_valid);
  a_beat_tagged :
  assert property (beat_take |-> tag_valid);
  a_rest_overflow :
  assert property (rest_push |-> rest_room);
  a_shadow_depth :
  assert property (requests_in - requests_out <= (QUEUE_W + 1)'(QUEUE) &&
                   owed_in - owed_out <= (QUEUE_W + 1)'(QUEUE));

endmodule
