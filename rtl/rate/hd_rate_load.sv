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
    input  logic            [           4:0]       beat_count
);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SUMMARY,
    ST_ENTRY_READ,
    ST_ENTRY_REQ,
    ST_ENTRY_WAIT
  } state_e;

  state_e                       state;
  // only the table region of the layout is read here
  /* verilator lint_off UNUSEDSIGNAL */
  hd_slot_layout_t              layout_q;
  logic            [ BLOCK_W:0] issued;
  logic            [ BLOCK_W:0] received;
  logic            [ADDR_W-1:0] table_addr;
  logic            [ INDEX_W:0] write_index;
  logic            [ BLOCK_W:0] request_k;
  logic                         request_pending;
  logic            [ INDEX_W:0] requested_entries;
  logic            [ INDEX_W:0] written_entries;
  hd_blk_summary_t              summary;
  /* verilator lint_on UNUSEDSIGNAL */

  assign summary = hd_blk_summary_t'(beat_data);
  assign busy    = state != ST_IDLE;

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  always_comb begin
    req_valid = 1'b0;
    req_addr  = table_addr;
    req_bytes = LEN_W'(16);
    if (state == ST_SUMMARY) begin
      req_valid = issued != (BLOCK_W + 1)'(layout_q.blocks);
    end else if (state == ST_ENTRY_REQ) begin
      req_valid = request_pending && count_rd_passes != '0;
      req_addr  = table_addr + ADDR_W'(16);
      req_bytes = LEN_W'(count_rd_passes) << 3;
    end
  end

  assign count_rd_en      = state == ST_ENTRY_READ;
  assign count_rd_k       = request_k[BLOCK_W-1:0];
  assign beat_ready       = state != ST_IDLE;

  // ---------------------------------------------------------------------------
  // Summaries
  // ---------------------------------------------------------------------------

  assign info_valid       = state == ST_SUMMARY && beat_valid;
  assign info_k           = received[BLOCK_W-1:0];
  assign info_passes      = summary.passes;
  assign info_zero_planes = PLANE_W'(summary.zero_planes);
  assign info_base        = total_passes;

  // ---------------------------------------------------------------------------
  // Pass entries, two a beat
  // ---------------------------------------------------------------------------

  always_comb begin
    cache_wr_en    = '0;
    cache_wr_index = write_index[INDEX_W-1:0];
    cache_wr_data  = {beat_data[127:64], beat_data[63:0]};
    if (state inside {ST_ENTRY_READ, ST_ENTRY_REQ, ST_ENTRY_WAIT} && beat_valid) begin
      cache_wr_en[0] = 1'b1;
      cache_wr_en[1] = beat_count > 5'd8;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  logic [INDEX_W+PASS_W:0] sum_next;

  assign sum_next = (INDEX_W + PASS_W + 1)'(total_passes) + (INDEX_W + PASS_W + 1)'(summary.passes);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state             <= ST_IDLE;
      layout_q          <= '0;
      issued            <= '0;
      received          <= '0;
      table_addr        <= '0;
      write_index       <= '0;
      request_k         <= '0;
      request_pending   <= 1'b0;
      requested_entries <= '0;
      written_entries   <= '0;
      total_passes      <= '0;
      streamed          <= 1'b0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (start) begin
            layout_q          <= layout;
            issued            <= '0;
            received          <= '0;
            table_addr        <= layout.table_base;
            write_index       <= '0;
            request_k         <= '0;
            request_pending   <= 1'b0;
            requested_entries <= '0;
            written_entries   <= '0;
            total_passes      <= '0;
            streamed          <= 1'b0;
            state             <= ST_SUMMARY;
          end
        end

        // The running pass total saturates one above the cache, which is
        // enough to choose streaming.
        ST_SUMMARY: begin
          if (req_valid && req_ready) begin
            issued     <= issued + 1'b1;
            table_addr <= table_addr + ADDR_W'(layout_q.table_stride);
          end
          if (beat_valid) begin
            received <= received + 1'b1;
            if (sum_next > (INDEX_W + PASS_W + 1)'(ENTRIES)) begin
              total_passes <= (INDEX_W + 1)'(ENTRIES) + 1'b1;
              streamed     <= 1'b1;
            end else begin
              total_passes <= (INDEX_W + 1)'(sum_next);
            end
            if (received + 1'b1 == (BLOCK_W + 1)'(layout_q.blocks)) begin
              table_addr <= layout_q.table_base;
              state      <= (streamed || sum_next > (INDEX_W + PASS_W + 1)'(ENTRIES)) ?
                            ST_IDLE : ST_ENTRY_READ;
            end
          end
          if (layout_q.blocks == '0) begin
            state <= ST_IDLE;
          end
        end

        // pass count of the next block, a clock before its request
        ST_ENTRY_READ: begin
          if (request_k == (BLOCK_W + 1)'(layout_q.blocks)) begin
            state <= ST_ENTRY_WAIT;
          end else begin
            request_pending <= 1'b1;
            state           <= ST_ENTRY_REQ;
          end
        end

        ST_ENTRY_REQ: begin
          if (!request_pending || count_rd_passes == '0 || req_ready) begin
            request_pending   <= 1'b0;
            requested_entries <= requested_entries + (INDEX_W + 1)'(count_rd_passes);
            request_k         <= request_k + 1'b1;
            table_addr        <= table_addr + ADDR_W'(layout_q.table_stride);
            state             <= ST_ENTRY_READ;
          end
        end

        ST_ENTRY_WAIT: begin
          if (written_entries == requested_entries) begin
            state <= ST_IDLE;
          end
        end

        default: state <= ST_IDLE;
      endcase

      if (state inside {ST_ENTRY_READ, ST_ENTRY_REQ, ST_ENTRY_WAIT} && beat_valid) begin
        write_index <= write_index + ((beat_count > 5'd8) ? (INDEX_W + 1)'(2) : (INDEX_W + 1)'(1));
        written_entries <= written_entries + ((beat_count > 5'd8) ? (INDEX_W + 1)'(2) : (INDEX_W + 1)'(1));
      end
    end
  end

endmodule
