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
    // pass counts read back for the entry requests
    output logic                                   count_rd_en,
    output logic            [   BLOCK_W-1:0]       count_rd_k,
    input  logic            [    PASS_W-1:0]       count_rd_passes,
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

  // The head of a table (its summary and first 30 entries) is read as one
  // burst of up to 16 beats. That saves a burst a block against the eight
  // bursts that port B keeps open for a client. A head stops at a page end.
  localparam int unsigned HEAD_BYTES_MAX = 16 * AXI_LEN_MAX;
  localparam int unsigned HEAD_W = $clog2(HEAD_BYTES_MAX + 1);
  localparam int unsigned RESTS = 8;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_HEAD,
    ST_REST_READ,
    ST_REST_REQ,
    ST_REST_WAIT
  } state_e;

  state_e                       state;
  // only the table region of the layout is read here
  /* verilator lint_off UNUSEDSIGNAL */
  hd_slot_layout_t              layout_q;
  hd_blk_summary_t              summary;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [ BLOCK_W:0] issued;
  logic            [ BLOCK_W:0] received;
  logic                         summary_next;
  logic            [  PASS_W:0] head_left;
  logic            [ADDR_W-1:0] table_addr;
  logic            [ INDEX_W:0] write_index;
  logic            [ BLOCK_W:0] request_k;
  logic                         request_pending;
  logic            [ INDEX_W:0] block_base;
  logic            [HEAD_W-1:0] head_bytes;
  logic            [HEAD_W-1:0] head_bytes_q;
  logic            [  PASS_W:0] head_entries;
  logic            [  PASS_W:0] rest_entries;

  assign summary = hd_blk_summary_t'(beat_data);
  assign busy    = state != ST_IDLE;

  // ---------------------------------------------------------------------------
  // Head length
  // ---------------------------------------------------------------------------

  logic [12:0] page_left;

  assign page_left = 13'h1000 - 13'(table_addr[11:0]);

  always_comb begin
    head_bytes = HEAD_W'(HEAD_BYTES_MAX);
    if (layout_q.table_stride < 24'(head_bytes)) begin
      head_bytes = HEAD_W'(layout_q.table_stride);
    end
    if (page_left < 13'(head_bytes)) begin
      head_bytes = HEAD_W'(page_left);
    end
  end

  assign head_entries = (PASS_W + 1)'(head_bytes_q >> 3) - (PASS_W + 1)'(2);
  assign rest_entries = (PASS_W + 1)'(count_rd_passes) - head_entries;

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  logic             head_beat;
  logic             rest_beat;
  logic             rest_room;
  logic             rest_push;
  logic             rest_valid;
  logic [INDEX_W:0] rest_base;
  logic             rest_wanted;

  assign rest_wanted = request_pending && !rest_entries[PASS_W] && rest_entries != '0;

  always_comb begin
    req_valid = 1'b0;
    req_addr  = table_addr;
    req_bytes = LEN_W'(head_bytes);
    if (state == ST_HEAD) begin
      req_valid = issued != (BLOCK_W + 1)'(layout_q.blocks);
    end else if (state == ST_REST_REQ) begin
      req_valid = rest_wanted && rest_room;
      req_addr  = table_addr + ADDR_W'(head_bytes_q);
      req_bytes = LEN_W'(rest_entries) << 3;
    end
  end

  assign count_rd_en = state == ST_REST_READ;
  assign count_rd_k  = request_k[BLOCK_W-1:0];
  assign beat_ready  = state != ST_IDLE;
  assign rest_push   = state == ST_REST_REQ && req_valid && req_ready;

  // cache index of each rest, in request order
  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo #(
      .WIDTH(INDEX_W + 1),
      .DEPTH(RESTS)
  ) u_rests (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (rest_push),
      .in_ready (rest_room),
      .in_data  (block_base + INDEX_W'(head_entries)),
      .out_valid(rest_valid),
      .out_ready(rest_beat && beat_last),
      .out_data (rest_base),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Summaries
  // ---------------------------------------------------------------------------

  assign head_beat        = state == ST_HEAD && beat_valid;
  assign rest_beat        = state inside {ST_REST_READ, ST_REST_REQ, ST_REST_WAIT} && beat_valid;
  assign info_valid       = head_beat && summary_next;
  assign info_k           = received[BLOCK_W-1:0];
  assign info_passes      = summary.passes;
  assign info_zero_planes = PLANE_W'(summary.zero_planes);
  assign info_base        = total_passes;

  // ---------------------------------------------------------------------------
  // Pass entries, two a beat
  // ---------------------------------------------------------------------------

  // Head beats past a block's own passes hold no entry and are not written.
  logic [INDEX_W:0] rest_index;
  logic             rest_first;

  always_comb begin
    cache_wr_en    = '0;
    cache_wr_index = write_index[INDEX_W-1:0];
    cache_wr_data  = {beat_data[127:64], beat_data[63:0]};
    if (head_beat && !summary_next) begin
      cache_wr_en[0] = head_left != '0;
      cache_wr_en[1] = head_left > (PASS_W + 1)'(1);
    end
    if (rest_beat) begin
      cache_wr_index = rest_first ? rest_base[INDEX_W-1:0] : rest_index[INDEX_W-1:0];
      cache_wr_en[0] = 1'b1;
      cache_wr_en[1] = beat_count > 5'd8;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  logic [INDEX_W+PASS_W:0] sum_next;
  logic                    over;

  assign sum_next = (INDEX_W + PASS_W + 1)'(total_passes) + (INDEX_W + PASS_W + 1)'(summary.passes);
  assign over = sum_next > (INDEX_W + PASS_W + 1)'(ENTRIES);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state           <= ST_IDLE;
      layout_q        <= '0;
      issued          <= '0;
      received        <= '0;
      summary_next    <= 1'b1;
      head_left       <= '0;
      table_addr      <= '0;
      write_index     <= '0;
      request_k       <= '0;
      request_pending <= 1'b0;
      block_base      <= '0;
      head_bytes_q    <= '0;
      total_passes    <= '0;
      streamed        <= 1'b0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (start) begin
            layout_q        <= layout;
            issued          <= '0;
            received        <= '0;
            summary_next    <= 1'b1;
            head_left       <= '0;
            table_addr      <= layout.table_base;
            write_index     <= '0;
            request_k       <= '0;
            request_pending <= 1'b0;
            block_base      <= '0;
            total_passes    <= '0;
            streamed        <= 1'b0;
            state           <= ST_HEAD;
          end
        end

        // The running pass total saturates one above the cache, which is
        // enough to choose streaming. Once it does, no entry is written.
        ST_HEAD: begin
          if (req_valid && req_ready) begin
            issued     <= issued + 1'b1;
            table_addr <= table_addr + ADDR_W'(layout_q.table_stride);
          end
          if (beat_valid) begin
            summary_next <= beat_last;
            if (summary_next) begin
              write_index <= total_passes;
              head_left   <= (streamed || over) ? '0 : (PASS_W + 1)'(summary.passes);
              if (over) begin
                total_passes <= (INDEX_W + 1)'(ENTRIES) + 1'b1;
                streamed     <= 1'b1;
              end else begin
                total_passes <= (INDEX_W + 1)'(sum_next);
              end
            end else begin
              write_index <= write_index + (INDEX_W + 1)'(2);
              head_left   <= (head_left > (PASS_W + 1)'(2)) ? head_left - (PASS_W + 1)'(2) : '0;
            end
            if (beat_last) begin
              received <= received + 1'b1;
              if (received + 1'b1 == (BLOCK_W + 1)'(layout_q.blocks)) begin
                table_addr <= layout_q.table_base;
                state      <= (streamed || (summary_next && over)) ? ST_IDLE : ST_REST_READ;
              end
            end
          end
          if (layout_q.blocks == '0) begin
            state <= ST_IDLE;
          end
        end

        // pass count and head length of the next block, a clock before its
        // rest is asked for
        ST_REST_READ: begin
          head_bytes_q <= head_bytes;
          if (request_k == (BLOCK_W + 1)'(layout_q.blocks)) begin
            state <= ST_REST_WAIT;
          end else begin
            request_pending <= 1'b1;
            state           <= ST_REST_REQ;
          end
        end

        ST_REST_REQ: begin
          if (!rest_wanted || (rest_room && req_ready)) begin
            request_pending <= 1'b0;
            block_base      <= block_base + (INDEX_W + 1)'(count_rd_passes);
            request_k       <= request_k + 1'b1;
            table_addr      <= table_addr + ADDR_W'(layout_q.table_stride);
            state           <= ST_REST_READ;
          end
        end

        ST_REST_WAIT: begin
          if (!rest_valid) begin
            state <= ST_IDLE;
          end
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      rest_index <= '0;
      rest_first <= 1'b1;
    end else if (rest_beat) begin
      rest_index <= (rest_first ? rest_base : rest_index) + (INDEX_W + 1)'(2);
      rest_first <= beat_last;
    end
  end

endmodule
