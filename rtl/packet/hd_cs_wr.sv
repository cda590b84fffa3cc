// =============================================================================
// hd_cs_wr.sv
// Codestream burst writer on port B
// =============================================================================

module hd_cs_wr
  import hd_pkg::*;
#(
    parameter int unsigned DEPTH       = 32,
    parameter int unsigned OUTSTANDING = 4
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                flush,
    input  logic                                start,
    input  logic               [    ADDR_W-1:0] base_addr,
    input  logic                                in_valid,
    output logic                                in_ready,
    input  logic               [AXI_DATA_W-1:0] in_data,
    input  logic               [AXI_STRB_W-1:0] in_strb,
    input  logic                                in_end,
           hd_axi_wr_if.client                  axi,
    output logic                                idle,
    output logic                                error
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned OUT_W = $clog2(OUTSTANDING + 1);
  localparam int unsigned BEAT_W = AXI_DATA_W + AXI_STRB_W;
  localparam int unsigned BURST_BEATS = AXI_LEN_MAX;

  // ---------------------------------------------------------------------------
  // Beat buffer
  // ---------------------------------------------------------------------------

  logic              beat_out_valid;
  logic              beat_out_ready;
  logic [BEAT_W-1:0] beat_out;
  logic [ CNT_W-1:0] beat_count;
  logic [ CNT_W-1:0] unclaimed;
  logic              discard;
  logic              drop_beat;

  hd_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(DEPTH)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  ({in_strb, in_data}),
      .out_valid(beat_out_valid),
      .out_ready(beat_out_ready),
      .out_data (beat_out),
      .count    (beat_count)
  );

  // ---------------------------------------------------------------------------
  // Address channel
  // ---------------------------------------------------------------------------

  logic [ADDR_W-1:0] next_addr;
  logic [       8:0] to_page;
  logic [ CNT_W-1:0] burst_max;
  logic [ CNT_W-1:0] burst_beats;
  logic              issue;
  logic [ OUT_W-1:0] outstanding;
  logic              len_in_ready;
  logic              len_out_valid;
  logic [       7:0] len_out;
  logic [ OUT_W-1:0] len_count;
  logic              aw_fire;
  logic              b_fire;
  logic              running;

  assign to_page = 9'd256 - 9'(next_addr[11:4]);
  assign burst_max = (to_page < 9'(BURST_BEATS)) ? CNT_W'(to_page) : CNT_W'(BURST_BEATS);
  assign burst_beats = (unclaimed < burst_max) ? unclaimed : burst_max;
  assign issue       = !axi.awvalid && running && !flush && !start && len_in_ready &&
                       (outstanding < OUT_W'(OUTSTANDING)) &&
                       ((unclaimed >= burst_max) || (in_end && unclaimed != '0));
  assign aw_fire = axi.awvalid && axi.awready;
  assign b_fire = axi.bvalid && axi.bready;

  // A flush keeps an offered address up until it is taken and keeps the
  // beats of every burst whose address was taken, because the arbiter
  // expects them. Beats that no burst claims are dropped.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      axi.awvalid <= 1'b0;
    end else if (aw_fire) begin
      axi.awvalid <= 1'b0;
    end else if (issue) begin
      axi.awvalid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      axi.awaddr <= next_addr;
      axi.awlen  <= 8'(burst_beats - 1'b1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      next_addr   <= '0;
      unclaimed   <= '0;
      outstanding <= '0;
      error       <= 1'b0;
      running     <= 1'b0;
    end else begin
      running <= 1'b1;
      if (start) begin
        next_addr <= base_addr;
        error     <= 1'b0;
      end else if (issue) begin
        next_addr <= next_addr + (ADDR_W'(burst_beats) << 4);
      end
      unclaimed   <= unclaimed + CNT_W'(in_valid && in_ready) - (issue ? burst_beats : '0);
      outstanding <= outstanding + OUT_W'(aw_fire) - OUT_W'(b_fire);
      if (b_fire && axi.bresp[1]) begin
        error <= 1'b1;
      end
    end
  end

  hd_fifo #(
      .WIDTH(8),
      .DEPTH(OUTSTANDING)
  ) u_lens (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (aw_fire),
      .in_ready (len_in_ready),
      .in_data  (axi.awlen),
      .out_valid(len_out_valid),
      .out_ready(axi.wvalid && axi.wready && axi.wlast),
      .out_data (len_out),
      .count    (len_count)
  );

  // ---------------------------------------------------------------------------
  // Data and response channels
  // ---------------------------------------------------------------------------

  logic [7:0] w_index;

  assign axi.wvalid     = len_out_valid && beat_out_valid;
  assign axi.wdata      = beat_out[AXI_DATA_W-1:0];
  assign axi.wstrb      = beat_out[BEAT_W-1:AXI_DATA_W];
  assign axi.wlast      = w_index == len_out;
  assign drop_beat      = (flush || discard) && (len_count == '0) && !axi.awvalid && beat_out_valid;
  assign beat_out_ready = (axi.wvalid && axi.wready) || drop_beat;
  assign axi.bready     = running;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discard <= 1'b0;
    end else if (flush) begin
      discard <= 1'b1;
    end else if ((len_count == '0) && !axi.awvalid && (beat_count == '0)) begin
      discard <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_index <= '0;
    end else if (axi.wvalid && axi.wready) begin
      w_index <= axi.wlast ? '0 : w_index + 8'd1;
    end
  end

  assign idle = (beat_count == '0) && !axi.awvalid && (len_count == '0) && (outstanding == '0);

endmodule
