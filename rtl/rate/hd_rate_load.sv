// =============================================================================
// hd_rate_load.sv
// Block summaries and pass tables into the rate stage
// =============================================================================

module hd_rate_load
  import hd_pkg::*;
#(
    parameter  int unsigned ENTRIES = 8192,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   flush,
    input  logic                                   start,
    input  hd_slot_layout_t                        layout,
    output logic                                   busy,
    output logic                                   streamed,
    output logic            [     INDEX_W:0]       total_passes,
    // block summaries, in block order
    output logic                                   info_valid,
    output logic            [   BLOCK_W-1:0]       info_k,
    output logic            [    PASS_W-1:0]       info_passes,
    output logic            [   PLANE_W-1:0]       info_zero_planes,
    output logic            [     INDEX_W:0]       info_base,
    // pass cache writes
    output logic            [           1:0]       cache_wr_en,
    output logic            [   INDEX_W-1:0]       cache_wr_index,
    output logic            [           1:0][63:0] cache_wr_data,
    // reader
    output logic                                   req_valid,
    input  logic                                   req_ready,
    output logic            [    ADDR_W-1:0]       req_addr,
    output logic            [     LEN_W-1:0]       req_bytes,
    input  logic                                   beat_valid,
    output logic                                   beat_ready,
    input  logic            [AXI_DATA_W-1:0]       beat_data,
    input  logic            [           4:0]       beat_count,
    input  logic                                   beat_last
);

  // The reader holds eight requests, and port B returns them in order.
  localparam int unsigned TAGS = 8;
  localparam int unsigned TAG_W = 1 + INDEX_W;
  localparam int unsigned REST_W = ADDR_W - 4 + PASS_W + INDEX_W;
  localparam int unsigned HEAD_BEATS_MAX = AXI_LEN_MAX;
  localparam int unsigned TIMER_W = 7;
  // A request holds its place in the reader for the read latency plus its
  // own beats, so heads of b beats keep a beat a clock while 7b covers the
  // latency.
  localparam int unsigned BEAT_SHARE = 7;

  typedef enum logic {
    ST_IDLE,
    ST_LOAD
  } state_e;

  state_e          state;
  // only the table region of the layout is read here
  /* verilator lint_off UNUSEDSIGNAL */
  hd_slot_layout_t layout_q;
  hd_blk_summary_t summary;
  /* verilator lint_on UNUSEDSIGNAL */

  assign summary = hd_blk_summary_t'(beat_data);
  assign busy    = state == ST_LOAD;

  // ---------------------------------------------------------------------------
  // Head beats from the read latency
  // ---------------------------------------------------------------------------

  // The latency is timed on the tile's first head, which has no earlier
  // beat to wait behind. Until it is known, and once the tile is beyond the
  // cache, a head is the summary alone.
  logic [TIMER_W-1:0] timer;
  logic               timing;
  logic               measured;
  logic [        4:0] measured_beats;
  logic [        4:0] sized_beats;
  logic [        4:0] head_beats;

  always_comb begin
    sized_beats = 5'd1;
    for (int b = 1; b < int'(HEAD_BEATS_MAX); b++) begin
      if (32'(timer) > 32'(BEAT_SHARE * b)) begin
        sized_beats = 5'(b + 1);
      end
    end
  end

  assign head_beats = (measured && !streamed) ? measured_beats : 5'd1;

  // ---------------------------------------------------------------------------
  // Head length
  // ---------------------------------------------------------------------------

  logic [ BLOCK_W:0] issued;
  logic [ADDR_W-1:0] head_addr;
  logic [      12:0] page_left;
  logic [       8:0] head_bytes;
  logic [       4:0] head_entries;

  assign page_left = 13'h1000 - 13'(head_addr[11:0]);

  always_comb begin
    head_bytes = 9'(head_beats) << 4;
    if (layout_q.table_stride < 24'(head_bytes)) begin
      head_bytes = 9'(layout_q.table_stride);
    end
    if (page_left < 13'(head_bytes)) begin
      head_bytes = 9'(page_left);
    end
  end

  assign head_entries = 5'((head_bytes >> 3) - 9'd2);

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  // A block's rest goes out ahead of further heads, so no head is issued
  // while a rest waits. Every rest waiting then comes from a head in flight,
  // and the queue of eight never refuses one.
  logic               rest_push;
  logic [ REST_W-1:0] rest_in;
  // checked by the bound checker: a rest is never refused
  /* verilator lint_off UNUSEDSIGNAL */
  logic               rest_room;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               rest_valid;
  logic [ REST_W-1:0] rest_out;
  logic [ ADDR_W-5:0] rest_line;
  logic [ PASS_W-1:0] rest_entries;
  logic [INDEX_W-1:0] rest_index;
  logic               tag_room;
  logic               tag_valid;
  logic [  TAG_W-1:0] tag_in;
  logic [  TAG_W-1:0] tag_out;
  logic               tag_rest;
  logic [INDEX_W-1:0] tag_value;
  logic               head_wanted;
  logic               req_fire;
  logic               head_fire;
  logic               beat_take;
  logic               beat_first;

  assign {rest_line, rest_entries, rest_index} = rest_out;
  assign {tag_rest, tag_value} = tag_out;

  assign head_wanted = busy && issued != (BLOCK_W + 1)'(layout_q.blocks) && !rest_valid;
  assign req_valid = (rest_valid || head_wanted) && tag_room;
  assign req_addr = rest_valid ? {rest_line, 4'd0} : head_addr;
  assign req_bytes = rest_valid ? LEN_W'(rest_entries) << 3 : LEN_W'(head_bytes);
  assign req_fire = req_valid && req_ready;
  assign head_fire = req_fire && !rest_valid;
  assign tag_in = rest_valid ? {1'b1, rest_index} : {1'b0, INDEX_W'(head_entries)};

  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo #(
      .WIDTH(REST_W),
      .DEPTH(TAGS)
  ) u_rests (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (rest_push),
      .in_ready (rest_room),
      .in_data  (rest_in),
      .out_valid(rest_valid),
      .out_ready(req_fire),
      .out_data (rest_out),
      .count    ()
  );

  // kind and cache index of every request in flight, in request order
  hd_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(TAGS)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (req_fire),
      .in_ready (tag_room),
      .in_data  (tag_in),
      .out_valid(tag_valid),
      .out_ready(beat_take && beat_last),
      .out_data (tag_out),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Summaries
  // ---------------------------------------------------------------------------

  logic [       BLOCK_W:0] received;
  logic [      ADDR_W-1:0] table_addr;
  logic                    summary_beat;
  logic [INDEX_W+PASS_W:0] sum_next;
  logic                    over;
  logic [        PASS_W:0] head_held;
  logic [        PASS_W:0] head_lines;

  assign beat_ready = busy;
  assign beat_take = beat_valid && beat_ready;
  assign summary_beat = beat_take && !tag_rest && beat_first;

  assign sum_next = (INDEX_W + PASS_W + 1)'(total_passes) + (INDEX_W + PASS_W + 1)'(summary.passes);
  assign over = sum_next > (INDEX_W + PASS_W + 1)'(ENTRIES);
  assign head_held = (PASS_W + 1)'(tag_value[4:0]);
  assign head_lines = (head_held + (PASS_W + 1)'(2)) >> 1;

  assign info_valid = summary_beat;
  assign info_k = received[BLOCK_W-1:0];
  assign info_passes = summary.passes;
  assign info_zero_planes = PLANE_W'(summary.zero_planes);
  assign info_base = total_passes;

  // The rest starts after the head's own bytes and ends at the block's last
  // entry.
  assign rest_push = summary_beat && !streamed && !over &&
                     (PASS_W + 1)'(summary.passes) > head_held;
  assign rest_in = {
    table_addr[ADDR_W-1:4] + (ADDR_W - 4)'(head_lines),
    summary.passes - PASS_W'(head_held),
    total_passes[INDEX_W-1:0] + INDEX_W'(head_held)
  };

  // ---------------------------------------------------------------------------
  // Pass entries, two a beat
  // ---------------------------------------------------------------------------

  // Head beats past a block's own passes hold no entry and are not written,
  // and no entry is written once the tile is beyond the cache.
  logic [INDEX_W-1:0] entry_index;
  logic [INDEX_W-1:0] write_index;
  logic [   PASS_W:0] head_left;

  assign write_index    = (tag_rest && beat_first) ? tag_value : entry_index;
  assign cache_wr_index = write_index;
  assign cache_wr_data  = {beat_data[127:64], beat_data[63:0]};

  always_comb begin
    cache_wr_en = '0;
    if (beat_take && !streamed && !beat_first && !tag_rest) begin
      cache_wr_en[0] = head_left != '0;
      cache_wr_en[1] = head_left > (PASS_W + 1)'(1);
    end
    if (beat_take && !streamed && tag_rest) begin
      cache_wr_en[0] = 1'b1;
      cache_wr_en[1] = beat_count > 5'd8;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  // The running pass total saturates one above the cache, which is enough
  // to choose streaming.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state        <= ST_IDLE;
      layout_q     <= '0;
      issued       <= '0;
      head_addr    <= '0;
      received     <= '0;
      table_addr   <= '0;
      beat_first   <= 1'b1;
      entry_index  <= '0;
      head_left    <= '0;
      total_passes <= '0;
      streamed     <= 1'b0;
    end else begin
      if (state == ST_IDLE) begin
        if (start) begin
          layout_q     <= layout;
          issued       <= '0;
          head_addr    <= layout.table_base;
          received     <= '0;
          table_addr   <= layout.table_base;
          beat_first   <= 1'b1;
          entry_index  <= '0;
          head_left    <= '0;
          total_passes <= '0;
          streamed     <= 1'b0;
          state        <= ST_LOAD;
        end
      end else begin
        if (head_fire) begin
          issued    <= issued + 1'b1;
          head_addr <= head_addr + ADDR_W'(layout_q.table_stride);
        end

        if (beat_take) begin
          beat_first  <= beat_last;
          entry_index <= write_index + INDEX_W'(2);
          head_left   <= (head_left > (PASS_W + 1)'(2)) ? head_left - (PASS_W + 1)'(2) : '0;
        end

        if (summary_beat) begin
          received    <= received + 1'b1;
          table_addr  <= table_addr + ADDR_W'(layout_q.table_stride);
          entry_index <= total_passes[INDEX_W-1:0];
          head_left   <= (streamed || over) ? '0 : (PASS_W + 1)'(summary.passes);
          if (over) begin
            total_passes <= (INDEX_W + 1)'(ENTRIES) + 1'b1;
            streamed     <= 1'b1;
          end else begin
            total_passes <= (INDEX_W + 1)'(sum_next);
          end
        end

        if (received == (BLOCK_W + 1)'(layout_q.blocks) && !tag_valid && !rest_valid) begin
          state <= ST_IDLE;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Latency of the first head
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      timer          <= '0;
      timing         <= 1'b0;
      measured       <= 1'b0;
      measured_beats <= 5'd1;
    end else begin
      if (state == ST_IDLE && start) begin
        timing   <= 1'b0;
        measured <= 1'b0;
      end else if (head_fire && issued == '0) begin
        timer  <= TIMER_W'(1);
        timing <= 1'b1;
      end else if (timing && !measured) begin
        if (beat_take) begin
          measured       <= 1'b1;
          measured_beats <= sized_beats;
        end else if (timer != '1) begin
          timer <= timer + 1'b1;
        end
      end
    end
  end

endmodule
