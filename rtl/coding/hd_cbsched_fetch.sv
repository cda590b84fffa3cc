// =============================================================================
// hd_cbsched_fetch.sv
// Code-block coefficient fetch into lane block buffers
// =============================================================================

module hd_cbsched_fetch
  import hd_pkg::*;
  import hd_cbsched_pkg::*;
#(
    parameter  int unsigned NUM_CODERS = NUM_CODERS_DEF,
    localparam int unsigned LANE_IDX_W = (NUM_CODERS > 1) ? $clog2(NUM_CODERS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // one block to fetch
    input  logic                  req_valid,
    output logic                  req_ready,
    input  logic [LANE_IDX_W-1:0] req_lane,
    input  logic [    ADDR_W-1:0] req_addr,
    input  logic [           6:0] req_width,
    input  logic [           6:0] req_height,
    input  logic [           2:0] req_xcb,

    hd_axi_rd_if.client axi,

    // fill bus shared by the lanes
    output logic [NUM_CODERS-1:0] fill_valid,
    output logic [           9:0] fill_addr,
    output logic [AXI_DATA_W-1:0] fill_data,
    output logic                  fill_done,
    output logic [LANE_IDX_W-1:0] fill_done_lane
);

  typedef struct packed {
    logic [LANE_IDX_W-1:0] lane;
    logic [9:0]            beat;
    logic [1:0]            word;
    logic                  block_end;
    logic                  drop;
  } burst_t;

  logic live;
  logic out_of_reset;

  // Ports open one clock after reset ends and close as soon as rst_n falls.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  assign live = rst_n && out_of_reset;

  // ---------------------------------------------------------------------------
  // Burst walk over the block area
  // ---------------------------------------------------------------------------

  // A block as wide as its row stride is read as one run, and a narrower
  // block row by row to skip the unused words. The lane takes every row of a
  // block under one beat wide from a beat of its own, so such a block is read
  // one beat a row and its row is moved down to word 0.
  logic                    busy;
  logic                    ar_hold;
  logic                    stale;
  logic   [LANE_IDX_W-1:0] lane;
  logic   [    ADDR_W-1:0] base;
  logic   [           6:0] rows_left;
  logic   [          10:0] row_beats;
  logic   [          12:0] row_word;
  logic   [           6:0] row_step;
  logic   [           9:0] fill_row;
  logic   [           9:0] fill_step;
  logic                    split;
  logic   [          10:0] done_beats;
  logic   [           8:0] page_left;
  logic   [          10:0] run_left;
  logic   [           4:0] burst_beats;
  logic   [          10:0] contiguous_beats;
  logic                    narrow;
  logic                    contiguous;
  logic                    last_burst;
  logic                    inflight_ready;
  logic                    ar_fire;
  logic   [    ADDR_W-1:0] burst_addr;
  burst_t                  burst_in;

  assign narrow           = req_xcb < 3'd2;
  assign contiguous       = !narrow && (req_width == (7'd1 << req_xcb));
  // A 64 x 64 block holds 4,096 words, so the word count needs 13 bits.
  assign contiguous_beats = 11'(((13'(req_height) << req_xcb) + 13'd3) >> 2);

  assign burst_addr       = base + ADDR_W'({10'(row_word >> 2) + 10'(done_beats), 4'b0000});
  assign page_left        = 9'd256 - {1'b0, burst_addr[11:4]};
  assign run_left         = row_beats - done_beats;
  always_comb begin
    burst_beats = 5'd16;
    if (run_left < 11'd16) begin
      burst_beats = 5'(run_left);
    end
    if (9'(burst_beats) > page_left) begin
      burst_beats = 5'(page_left);
    end
  end
  assign last_burst  = (rows_left == 7'd1) && (11'(burst_beats) == run_left);

  assign req_ready   = live && !busy && !flush;
  // An address already offered stays up through a flush until it is taken.
  assign axi.arvalid = live && busy && inflight_ready && (!flush || ar_hold);
  assign axi.araddr  = burst_addr;
  assign axi.arlen   = 8'(burst_beats - 5'd1);
  assign ar_fire     = axi.arvalid && axi.arready;

  always_comb begin
    burst_in.lane      = lane;
    burst_in.beat      = fill_row + 10'(done_beats);
    burst_in.word      = split ? row_word[1:0] : 2'd0;
    burst_in.block_end = last_burst;
    burst_in.drop      = stale;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_hold <= 1'b0;
    end else begin
      ar_hold <= axi.arvalid && !axi.arready;
    end
  end

  // An address still offered when a flush ends is sent afterwards. Its burst
  // is marked so that the data is dropped, and the block ends with it.
  always_ff @(posedge clk) begin
    if (!rst_n || ar_fire) begin
      stale <= 1'b0;
    end else if (flush && axi.arvalid) begin
      stale <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || (flush && !axi.arvalid)) begin
      busy <= 1'b0;
    end else if (req_valid && req_ready) begin
      busy <= 1'b1;
    end else if (ar_fire && (last_burst || stale)) begin
      busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid && req_ready) begin
      lane       <= req_lane;
      base       <= req_addr;
      split      <= narrow;
      rows_left  <= contiguous ? 7'd1 : req_height;
      row_beats  <= contiguous ? contiguous_beats : ((11'(req_width) + 11'd3) >> 2);
      row_step   <= 7'd1 << req_xcb;
      fill_step  <= narrow ? 10'd1 : 10'((11'd1 << req_xcb) >> 2);
      row_word   <= '0;
      fill_row   <= '0;
      done_beats <= '0;
    end else if (ar_fire) begin
      if (11'(burst_beats) == run_left) begin
        rows_left  <= rows_left - 7'd1;
        row_word   <= row_word + 13'(row_step);
        fill_row   <= fill_row + fill_step;
        done_beats <= '0;
      end else begin
        done_beats <= done_beats + 11'(burst_beats);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bursts in flight, answered in order
  // ---------------------------------------------------------------------------

  logic head_valid;
  logic head_pop;
  burst_t head;
  logic [9:0] beat_offset;
  logic r_fire;

  hd_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(FETCHES_MAX)
  ) u_inflight (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (ar_fire),
      .in_ready (inflight_ready),
      .in_data  (burst_in),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign axi.rready = live;
  assign r_fire     = axi.rvalid && axi.rready;
  assign head_pop   = r_fire && axi.rlast;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      beat_offset <= '0;
    end else if (head_pop) begin
      beat_offset <= '0;
    end else if (r_fire) begin
      beat_offset <= beat_offset + 10'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Fill bus, one clock behind the read data
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      fill_valid <= '0;
      fill_done  <= 1'b0;
    end else begin
      fill_valid <= '0;
      if (r_fire && head_valid && !head.drop) begin
        fill_valid[head.lane] <= 1'b1;
      end
      fill_done <= head_pop && head_valid && head.block_end && !head.drop;
    end
  end

  always_ff @(posedge clk) begin
    if (r_fire) begin
      fill_addr      <= head.beat + beat_offset;
      fill_data      <= axi.rdata >> {head.word, 5'd0};
      fill_done_lane <= head.lane;
    end
  end

endmodule
