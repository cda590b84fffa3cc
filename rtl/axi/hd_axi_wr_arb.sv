// =============================================================================
// hd_axi_wr_arb.sv
// Round-robin AXI4 write arbiter with ID map
// =============================================================================

module hd_axi_wr_arb
  import hd_pkg::*;
  import hd_axi_pkg::*;
#(
    parameter  int unsigned CLIENTS         = 1,
    parameter  int unsigned OUTSTANDING_MAX = 8,
    parameter  hd_id_map_t  ID_MAP          = identity_id_map(),
    parameter  int unsigned W_QUEUE_DEPTH   = 4,
    localparam int unsigned CLIENT_W        = (CLIENTS > 1) ? $clog2(CLIENTS) : 1,
    localparam int unsigned COUNT_W         = $clog2(OUTSTANDING_MAX + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    hd_axi_wr_if.arb client[CLIENTS],

    output logic                  m_awvalid,
    input  logic                  m_awready,
    output logic [  AXI_ID_W-1:0] m_awid,
    output logic [    ADDR_W-1:0] m_awaddr,
    output logic [           7:0] m_awlen,
    output logic [           2:0] m_awsize,
    output logic [           1:0] m_awburst,
    output logic                  m_awlock,
    output logic [           3:0] m_awcache,
    output logic [           2:0] m_awprot,
    output logic [           3:0] m_awqos,
    output logic                  m_wvalid,
    input  logic                  m_wready,
    output logic [AXI_DATA_W-1:0] m_wdata,
    output logic [AXI_STRB_W-1:0] m_wstrb,
    output logic                  m_wlast,
    input  logic                  m_bvalid,
    output logic                  m_bready,
    input  logic [  AXI_ID_W-1:0] m_bid,
    input  logic [           1:0] m_bresp,

    output logic                err_valid,
    output logic [AXI_ID_W-1:0] err_id,
    output logic                idle
);

  localparam int unsigned W_ENTRY_W = CLIENT_W + 8;
  localparam int unsigned W_COUNT_W = $clog2(W_QUEUE_DEPTH + 1);
  // Three entries let an offer be made every clock while the port takes one
  // address a clock, because the offer counts the entry it may fill.
  localparam int unsigned AW_QUEUE_DEPTH = 3;
  localparam int unsigned AW_COUNT_W = $clog2(AW_QUEUE_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Client bundles to flat arrays
  // ---------------------------------------------------------------------------

  logic [CLIENTS-1:0]                 req_valid;
  logic [CLIENTS-1:0][    ADDR_W-1:0] req_addr;
  logic [CLIENTS-1:0][           7:0] req_len;
  logic [CLIENTS-1:0]                 client_wvalid;
  logic [CLIENTS-1:0][AXI_DATA_W-1:0] client_wdata;
  logic [CLIENTS-1:0][AXI_STRB_W-1:0] client_wstrb;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CLIENTS-1:0]                 client_wlast;
  logic [CLIENTS-1:0]                 take_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CLIENTS-1:0]                 offer;
  logic [CLIENTS-1:0]                 grant;
  logic [CLIENTS-1:0]                 w_take;
  logic [        1:0]                 b_resp_q;
  logic [CLIENTS-1:0]                 b_hit;
  logic [CLIENTS-1:0]                 sink_take;
  logic [CLIENTS-1:0]                 sink_respond;
  logic [CLIENTS-1:0]                 sink_busy;
  logic [CLIENTS-1:0]                 sink_data_done;
  logic [CLIENTS-1:0][           7:0] sink_len;
  logic [CLIENTS-1:0][           7:0] sink_beat;
  logic [CLIENTS-1:0]                 sink_wtake;
  logic [CLIENTS-1:0]                 sink_wlast;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    assign req_valid[c]      = client[c].awvalid;
    assign req_addr[c]       = client[c].awaddr;
    assign req_len[c]        = client[c].awlen;
    assign client_wvalid[c]  = client[c].wvalid;
    assign client_wdata[c]   = client[c].wdata;
    assign client_wstrb[c]   = client[c].wstrb;
    assign client_wlast[c]   = client[c].wlast;
    assign client[c].awready = (offer[c] && !flush) || sink_take[c];
    assign client[c].wready  = w_take[c];
    assign client[c].bvalid  = b_hit[c] || sink_respond[c];
    assign client[c].bresp   = sink_respond[c] ? AXI_RESP_OKAY : b_resp_q;
  end

  // ---------------------------------------------------------------------------
  // Address offers
  // ---------------------------------------------------------------------------

  // AWREADY of a client comes from a register, so neither the port's AWREADY
  // nor another client's AWVALID reaches it. The offer of each clock goes to
  // the next requesting client in turn and stays parked on the last winner
  // when none is waiting, so a client that keeps AWVALID high is taken every
  // clock. An offer holds room in both queues and under the client's limit
  // for the burst it may take.
  logic [   CLIENTS-1:0][COUNT_W-1:0] outstanding;
  logic [   CLIENTS-1:0]              room_next;
  logic [   CLIENTS-1:0]              eligible;
  logic                               offer_valid_q;
  logic [  CLIENT_W-1:0]              last_winner;
  logic [  CLIENT_W-1:0]              winner;
  logic                               any_winner;
  logic                               take;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                               aw_queue_ready;
  logic                               w_queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [AW_COUNT_W-1:0]              aw_queue_count;
  logic [ W_COUNT_W-1:0]              w_queue_count;
  logic                               queue_room;

  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      offer[c] = offer_valid_q && (last_winner == CLIENT_W'(c));
      grant[c] = offer[c] && req_valid[c] && !flush;
    end
  end

  assign take = |grant;
  assign queue_room = (32'(aw_queue_count) + 32'(take) < AW_QUEUE_DEPTH)
      && (32'(w_queue_count) + 32'(take) < W_QUEUE_DEPTH);

  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      room_next[c] = !flush && queue_room
          && (32'(outstanding[c]) + 32'(grant[c]) < OUTSTANDING_MAX);
      eligible[c] = req_valid[c] && !grant[c] && room_next[c];
    end
  end

  // Search from the client after the last winner, wrapping once
  always_comb begin
    logic [CLIENT_W:0] index;
    winner     = last_winner;
    any_winner = 1'b0;
    for (int step = CLIENTS; step >= 1; step--) begin
      index = (CLIENT_W + 1)'(last_winner) + (CLIENT_W + 1)'(step);
      if (index >= (CLIENT_W + 1)'(CLIENTS)) begin
        index = index - (CLIENT_W + 1)'(CLIENTS);
      end
      if (eligible[index[CLIENT_W-1:0]]) begin
        winner     = index[CLIENT_W-1:0];
        any_winner = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
      last_winner   <= CLIENT_W'(CLIENTS - 1);
    end else begin
      offer_valid_q <= any_winner || room_next[last_winner];
      if (any_winner) begin
        last_winner <= winner;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Address queue
  // ---------------------------------------------------------------------------

  logic                aw_queue_valid;
  logic [CLIENT_W-1:0] aw_client;
  logic [  ADDR_W-1:0] aw_addr;
  logic [         7:0] aw_len;

  hd_fifo #(
      .WIDTH(CLIENT_W + ADDR_W + 8),
      .DEPTH(AW_QUEUE_DEPTH)
  ) u_aw_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (take),
      .in_ready (aw_queue_ready),
      .in_data  ({last_winner, req_addr[last_winner], req_len[last_winner]}),
      .out_valid(aw_queue_valid),
      .out_ready(m_awready),
      .out_data ({aw_client, aw_addr, aw_len}),
      .count    (aw_queue_count)
  );

  assign m_awvalid = rst_n && aw_queue_valid;
  assign m_awid    = ID_MAP[aw_client];
  assign m_awaddr  = aw_addr;
  assign m_awlen   = aw_len;
  assign m_awsize  = AXI_SIZE_16B;
  assign m_awburst = AXI_BURST_INCR;
  assign m_awlock  = 1'b0;
  assign m_awcache = 4'd0;
  assign m_awprot  = 3'd0;
  assign m_awqos   = 4'd0;

  // ---------------------------------------------------------------------------
  // Write data in address order
  // ---------------------------------------------------------------------------

  logic                  w_head_valid;
  logic [ W_ENTRY_W-1:0] w_head;
  logic [  CLIENT_W-1:0] w_client;
  logic [           7:0] w_len;
  logic [           7:0] beat_q;
  logic                  beat_last;
  logic                  src_valid;
  logic [AXI_DATA_W-1:0] src_data;
  logic [AXI_STRB_W-1:0] src_strb;
  logic                  skid_ready;
  logic                  beat_take;

  hd_fifo #(
      .WIDTH(W_ENTRY_W),
      .DEPTH(W_QUEUE_DEPTH)
  ) u_w_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (take),
      .in_ready (w_queue_ready),
      .in_data  ({last_winner, req_len[last_winner]}),
      .out_valid(w_head_valid),
      .out_ready(beat_take && beat_last),
      .out_data (w_head),
      .count    (w_queue_count)
  );

  assign w_client  = w_head[W_ENTRY_W-1-:CLIENT_W];
  assign w_len     = w_head[7:0];
  assign beat_last = (beat_q == w_len);

  // A client delivers the beats of every burst granted to it, in a flush
  // too, so a granted burst always ends with its own data.
  assign src_valid = w_head_valid && client_wvalid[w_client];
  assign src_data  = client_wdata[w_client];
  assign src_strb  = client_wstrb[w_client];
  assign beat_take = src_valid && skid_ready;

  always_comb begin
    w_take    = sink_wtake;
    take_last = sink_wlast;
    if (w_head_valid && skid_ready) begin
      w_take[w_client]    = 1'b1;
      take_last[w_client] = beat_last;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (beat_take) begin
      beat_q <= beat_last ? 8'd0 : beat_q + 8'd1;
    end
  end

  // Bursts of each client still waiting in the W queue
  logic [CLIENTS-1:0][$clog2(W_QUEUE_DEPTH + 1)-1:0] queued;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_queued
    logic burst_sent;

    assign burst_sent = beat_take && beat_last && (w_client == CLIENT_W'(c));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        queued[c] <= '0;
      end else begin
        queued[c] <= queued[c] + ($clog2(W_QUEUE_DEPTH + 1))'(grant[c]) -
            ($clog2(W_QUEUE_DEPTH + 1))'(burst_sent);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Addresses offered during a flush
  // ---------------------------------------------------------------------------

  // An address still offered when a flush starts is accepted here and never
  // reaches the port, so nothing is issued after an abort. Its beats are
  // taken once the client's granted bursts have their data, and an OKAY
  // response follows its real ones, because every client counts responses.
  for (genvar c = 0; c < CLIENTS; c++) begin : g_sink
    assign sink_take[c] = flush && req_valid[c] && !sink_busy[c];
    assign sink_wtake[c] = sink_busy[c] && !sink_data_done[c] && (queued[c] == '0);
    assign sink_wlast[c] = (sink_beat[c] == sink_len[c]);
    assign sink_respond[c] = sink_busy[c] && sink_data_done[c] && (outstanding[c] == '0)
        && !b_hit[c];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sink_busy[c]      <= 1'b0;
        sink_data_done[c] <= 1'b0;
        sink_beat[c]      <= '0;
      end else if (sink_take[c]) begin
        sink_busy[c]      <= 1'b1;
        sink_data_done[c] <= 1'b0;
        sink_beat[c]      <= '0;
      end else if (sink_respond[c]) begin
        sink_busy[c] <= 1'b0;
      end else if (sink_wtake[c] && client_wvalid[c]) begin
        sink_beat[c] <= sink_beat[c] + 8'd1;
        if (sink_wlast[c]) begin
          sink_data_done[c] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (sink_take[c]) begin
        sink_len[c] <= req_len[c];
      end
    end
  end

  logic                  w_out_valid;
  logic [AXI_DATA_W-1:0] w_out_data;
  logic [AXI_STRB_W-1:0] w_out_strb;
  logic                  w_out_last;

  hd_skid #(
      .WIDTH(AXI_DATA_W + AXI_STRB_W + 1)
  ) u_w_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (src_valid),
      .in_ready (skid_ready),
      .in_data  ({src_data, src_strb, beat_last}),
      .out_valid(w_out_valid),
      .out_ready(m_wready),
      .out_data ({w_out_data, w_out_strb, w_out_last})
  );

  assign m_wvalid = rst_n && w_out_valid;
  assign m_wdata  = w_out_data;
  assign m_wstrb  = w_out_strb;
  assign m_wlast  = w_out_last;

  // ---------------------------------------------------------------------------
  // Write responses and outstanding bursts
  // ---------------------------------------------------------------------------

  // Responses pass through a register on their way to the clients
  logic                b_valid_q;
  logic [AXI_ID_W-1:0] b_id_q;

  assign m_bready = rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= m_bvalid;
    end
  end

  always_ff @(posedge clk) begin
    if (m_bvalid) begin
      b_id_q   <= m_bid;
      b_resp_q <= m_bresp;
    end
  end

  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      b_hit[c] = b_valid_q && (b_id_q == ID_MAP[c]);
    end
  end

  for (genvar c = 0; c < CLIENTS; c++) begin : g_count
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        outstanding[c] <= '0;
      end else begin
        outstanding[c] <= outstanding[c] + COUNT_W'(grant[c]) - COUNT_W'(b_hit[c]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Error report and idle
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
      err_id    <= '0;
    end else begin
      err_valid <= m_bvalid && m_bready && m_bresp[1];
      err_id    <= m_bid;
    end
  end

  assign idle = !aw_queue_valid && !w_head_valid && !w_out_valid && (outstanding == '0)
      && (sink_busy == '0)
      && (req_valid == '0);

endmodule
