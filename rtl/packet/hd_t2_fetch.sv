// =============================================================================
// hd_t2_fetch.sv
// Byte-range reader on port B with beat annotation
// =============================================================================

module hd_t2_fetch
  import hd_pkg::*;
#(
    parameter int unsigned DEPTH    = 32,
    parameter int unsigned REQUESTS = 8,
    // beats held in a two-port memory ahead of a short queue in flops, so
    // that enough bursts are in flight to cover the read latency
    parameter bit          RAM      = 1'b0,
    // bits kept of a request's byte count
    parameter int unsigned BYTES_W  = LEN_W
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                flush,
    input  logic                                req_valid,
    output logic                                req_ready,
    input  logic               [    ADDR_W-1:0] req_addr,
    // bits above BYTES_W are zero, which the bound checker asserts
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               [     LEN_W-1:0] req_bytes,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                out_valid,
    input  logic                                out_ready,
    output logic               [AXI_DATA_W-1:0] out_data,
    output logic               [           3:0] out_lo,
    output logic               [           4:0] out_count,
    output logic                                out_last,
           hd_axi_rd_if.client                  axi
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned REQ_W = ADDR_W + BYTES_W;
  localparam int unsigned OUT_REQ_W = 4 + LEN_W;
  localparam int unsigned RPTR_W = (REQUESTS > 1) ? $clog2(REQUESTS) : 1;
  localparam int unsigned RCNT_W = $clog2(REQUESTS + 1);

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  // Every request is kept once, for the address side and for the annotation
  // of its beats on the way out. The address side takes a request before any
  // of its beats can return, so the annotation never passes it, and a
  // request leaves when the annotation retires it.
  logic                 ar_req_valid;
  logic                 ar_req_ready;
  logic [    REQ_W-1:0] ar_req;
  logic                 out_req_valid;
  logic                 out_req_ready;
  logic [OUT_REQ_W-1:0] out_req;
  logic                 req_fire;
  logic                 ar_take;
  logic                 out_take;

  logic [REQUESTS-1:0][REQ_W-1:0] requests;
  logic [  RPTR_W-1:0]            req_wr;
  logic [  RPTR_W-1:0]            ar_rd;
  logic [  RPTR_W-1:0]            out_rd;
  // requests not yet retired, and those not yet taken by the address side
  logic [  RCNT_W-1:0]            req_held;
  logic [  RCNT_W-1:0]            req_waiting;

  function automatic logic [RPTR_W-1:0] req_next(input logic [RPTR_W-1:0] ptr);
    return (ptr == RPTR_W'(REQUESTS - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign req_ready     = req_held != RCNT_W'(REQUESTS);
  assign req_fire      = req_valid && req_ready;
  assign ar_req_valid  = req_waiting != '0;
  assign ar_req        = requests[ar_rd];
  assign out_req_valid = req_held != '0;
  assign out_req       = {requests[out_rd][BYTES_W+3:BYTES_W], LEN_W'(requests[out_rd][BYTES_W-1:0])};
  assign ar_take       = ar_req_valid && ar_req_ready;
  assign out_take      = out_req_valid && out_req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      req_wr      <= '0;
      ar_rd       <= '0;
      out_rd      <= '0;
      req_held    <= '0;
      req_waiting <= '0;
    end else begin
      if (req_fire) begin
        req_wr <= req_next(req_wr);
      end
      if (ar_take) begin
        ar_rd <= req_next(ar_rd);
      end
      if (out_take) begin
        out_rd <= req_next(out_rd);
      end
      req_held    <= req_held + RCNT_W'(req_fire) - RCNT_W'(out_take);
      req_waiting <= req_waiting + RCNT_W'(req_fire) - RCNT_W'(ar_take);
    end
  end

  always_ff @(posedge clk) begin
    if (req_fire) begin
      requests[req_wr] <= {req_addr, BYTES_W'(req_bytes)};
    end
  end

  // ---------------------------------------------------------------------------
  // Address channel
  // ---------------------------------------------------------------------------

  logic              ar_active;
  logic [ADDR_W-1:0] ar_addr;
  logic [ LEN_W-1:0] ar_beats;
  logic [       8:0] to_page;
  logic [       4:0] burst_max;
  logic [       4:0] burst;
  logic [ CNT_W-1:0] inflight;
  logic [ CNT_W-1:0] buffered;
  logic [   CNT_W:0] room;
  logic              issue;
  logic              issue_last;
  logic              running;
  logic [ADDR_W-1:0] first_beat;
  logic [ADDR_W-4:0] end_beat;

  assign first_beat = {ar_req[REQ_W-1:BYTES_W+4], 4'd0};
  assign end_beat     = (ADDR_W - 3)'(({1'b0, ar_req[REQ_W-1:BYTES_W]} + (ADDR_W + 1)'(ar_req[BYTES_W-1:0]) +
                                      33'd15) >> 4);
  assign to_page = 9'd256 - 9'(ar_addr[11:4]);
  assign burst_max = (to_page < 9'(AXI_LEN_MAX)) ? 5'(to_page) : 5'(AXI_LEN_MAX);
  assign burst = (ar_beats < LEN_W'(burst_max)) ? 5'(ar_beats) : burst_max;
  assign room = (CNT_W + 1)'(DEPTH) - (CNT_W + 1)'(inflight) - (CNT_W + 1)'(buffered);
  // A burst may follow the one being accepted, and the next request is
  // taken in the clock of its predecessor's last burst.
  assign issue = running && ar_active && (!axi.arvalid || axi.arready) &&
                 (room >= (CNT_W + 1)'(burst));
  assign issue_last = ar_beats == LEN_W'(burst);
  assign ar_req_ready = !ar_active || (issue && issue_last);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      ar_active   <= 1'b0;
      ar_addr     <= '0;
      ar_beats    <= '0;
      axi.arvalid <= 1'b0;
      axi.araddr  <= '0;
      axi.arlen   <= '0;
      inflight    <= '0;
      running     <= 1'b0;
    end else begin
      running <= 1'b1;

      if (axi.arvalid && axi.arready) begin
        axi.arvalid <= 1'b0;
      end

      if (issue) begin
        axi.arvalid <= 1'b1;
        axi.araddr  <= ar_addr;
        axi.arlen   <= 8'(burst - 5'd1);
        ar_addr     <= ar_addr + (ADDR_W'(burst) << 4);
        ar_beats    <= ar_beats - LEN_W'(burst);
        ar_active   <= !issue_last;
      end

      // empty requests produce no beat and are dropped here
      if (ar_req_valid && ar_req_ready) begin
        ar_addr   <= first_beat;
        ar_beats  <= LEN_W'(end_beat - (ADDR_W - 3)'(first_beat[ADDR_W-1:4]));
        ar_active <= ar_req[BYTES_W-1:0] != '0;
      end

      inflight <= inflight + (issue ? CNT_W'(burst) : '0) - CNT_W'(axi.rvalid && axi.rready);
    end
  end

  // ---------------------------------------------------------------------------
  // Data buffer
  // ---------------------------------------------------------------------------

  localparam int unsigned QUEUE = RAM ? 4 : DEPTH;
  localparam int unsigned QCNT_W = $clog2(QUEUE + 1);

  logic                  beat_valid;
  logic                  beat_ready;
  logic [AXI_DATA_W-1:0] beat;
  logic                  queue_in_valid;
  logic [AXI_DATA_W-1:0] queue_in;
  logic [    QCNT_W-1:0] queued;
  // checked by the bound checker: a beat is never refused
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  r_room;
  /* verilator lint_on UNUSEDSIGNAL */

  assign axi.rready = running;

  // A burst is issued only with room for it, so the buffer never refuses a beat.
  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(QUEUE)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (queue_in_valid),
      .in_ready (),
      .in_data  (queue_in),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data (beat),
      .count    (queued)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  if (RAM) begin : g_ram

    localparam int unsigned PTR_W = $clog2(DEPTH);

    logic [   PTR_W-1:0] wr_ptr;
    logic [   PTR_W-1:0] rd_ptr;
    logic [   CNT_W-1:0] stored;
    logic                rd_issue;
    logic                rd_pending;
    logic [AXI_DATA_W-1:0] rd_data;

    // The memory's word comes a clock after its read, and the queue keeps
    // room for it.
    assign rd_issue = (stored != '0) && (32'(queued) + 32'(rd_pending) < QUEUE - 1);

    hd_ram_2p #(
        .WIDTH (AXI_DATA_W),
        .DEPTH (DEPTH),
        .MASKED(1'b0)
    ) u_store (
        .clk    (clk),
        .rd_en  (rd_issue),
        .rd_addr(rd_ptr),
        .rd_data(rd_data),
        .wr_en  (axi.rvalid && axi.rready),
        .wr_addr(wr_ptr),
        .wr_data(axi.rdata),
        .wr_mask('1)
    );

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        wr_ptr     <= '0;
        rd_ptr     <= '0;
        stored     <= '0;
        rd_pending <= 1'b0;
      end else begin
        if (axi.rvalid && axi.rready) begin
          wr_ptr <= wr_ptr + 1'b1;
        end
        if (rd_issue) begin
          rd_ptr <= rd_ptr + 1'b1;
        end
        stored     <= stored + CNT_W'(axi.rvalid && axi.rready) - CNT_W'(rd_issue);
        rd_pending <= rd_issue;
      end
    end

    assign queue_in_valid = rd_pending;
    assign queue_in       = rd_data;
    assign buffered       = stored + CNT_W'(rd_pending) + CNT_W'(queued);
    assign r_room         = stored != CNT_W'(DEPTH);

  end else begin : g_flops

    assign queue_in_valid = axi.rvalid && axi.rready;
    assign queue_in       = axi.rdata;
    assign buffered       = CNT_W'(queued);
    assign r_room         = queued != QCNT_W'(QUEUE);

  end

  // ---------------------------------------------------------------------------
  // Annotation
  // ---------------------------------------------------------------------------

  logic             out_started;
  logic [LEN_W-1:0] out_left;
  logic [      3:0] lo;
  logic [LEN_W-1:0] left;
  logic [      4:0] span;

  assign lo = out_started ? 4'd0 : out_req[LEN_W+3:LEN_W];
  assign left = out_started ? out_left : out_req[LEN_W-1:0];
  assign span = 5'd16 - 5'(lo);
  assign out_count = (left < LEN_W'(span)) ? 5'(left) : span;
  assign out_lo = lo;
  assign out_last = left <= LEN_W'(span);
  assign out_data = beat;
  assign out_valid = beat_valid && out_req_valid;
  assign beat_ready = out_valid && out_ready;

  // Empty requests are retired without a beat.
  assign out_req_ready = (out_valid && out_ready && out_last) ||
                         (out_req_valid && !out_started && out_req[LEN_W-1:0] == '0);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      out_started <= 1'b0;
      out_left    <= '0;
    end else if (out_valid && out_ready) begin
      out_started <= !out_last;
      out_left    <= left - LEN_W'(out_count);
    end
  end

endmodule
