// =============================================================================
// hd_axi_rd_arb.sv
// Round-robin AXI4 read arbiter with ID routing
// =============================================================================

module hd_axi_rd_arb
  import hd_pkg::*;
#(
    parameter  int unsigned CLIENTS         = 2,
    parameter  int unsigned OUTSTANDING_MAX = 8,
    localparam int unsigned CLIENT_W        = (CLIENTS > 1) ? $clog2(CLIENTS) : 1,
    localparam int unsigned COUNT_W         = $clog2(OUTSTANDING_MAX + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    hd_axi_rd_if.arb client[CLIENTS],

    output logic                  m_arvalid,
    input  logic                  m_arready,
    output logic [  AXI_ID_W-1:0] m_arid,
    output logic [    ADDR_W-1:0] m_araddr,
    output logic [           7:0] m_arlen,
    output logic [           2:0] m_arsize,
    output logic [           1:0] m_arburst,
    output logic                  m_arlock,
    output logic [           3:0] m_arcache,
    output logic [           2:0] m_arprot,
    output logic [           3:0] m_arqos,
    input  logic                  m_rvalid,
    output logic                  m_rready,
    input  logic [  AXI_ID_W-1:0] m_rid,
    input  logic [AXI_DATA_W-1:0] m_rdata,
    input  logic [           1:0] m_rresp,
    input  logic                  m_rlast,

    output logic                err_valid,
    output logic [AXI_ID_W-1:0] err_id,
    output logic                idle
);

  // ---------------------------------------------------------------------------
  // Client bundles to flat arrays
  // ---------------------------------------------------------------------------

  logic [CLIENTS-1:0]             req_valid;
  logic [CLIENTS-1:0][ADDR_W-1:0] req_addr;
  logic [CLIENTS-1:0][       7:0] req_len;
  logic [CLIENTS-1:0]             client_rready;
  logic [CLIENTS-1:0]             grant;
  logic [CLIENTS-1:0]             r_hit;

  logic [CLIENTS-1:0]             sink_take;
  logic [CLIENTS-1:0]             sink_send;
  logic [CLIENTS-1:0]             sink_last;
  logic [CLIENTS-1:0]             sink_busy;
  logic [CLIENTS-1:0][       7:0] sink_len;
  logic [CLIENTS-1:0][       7:0] sink_beat;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    assign req_valid[c]      = client[c].arvalid;
    assign req_addr[c]       = client[c].araddr;
    assign req_len[c]        = client[c].arlen;
    assign client_rready[c]  = client[c].rready;
    assign client[c].arready = grant[c] || sink_take[c];
    assign client[c].rvalid  = r_hit[c] || sink_send[c];
    assign client[c].rdata   = sink_send[c] ? '0 : m_rdata;
    assign client[c].rresp   = sink_send[c] ? AXI_RESP_OKAY : m_rresp;
    assign client[c].rlast   = sink_send[c] ? sink_last[c] : m_rlast;
  end

  // ---------------------------------------------------------------------------
  // Address arbitration
  // ---------------------------------------------------------------------------

  logic [ CLIENTS-1:0][COUNT_W-1:0] outstanding;
  logic [ CLIENTS-1:0]              eligible;
  logic [CLIENT_W-1:0]              last_winner;
  logic [CLIENT_W-1:0]              winner;
  logic                             any_grant;
  logic                             ar_valid_q;
  logic [CLIENT_W-1:0]              ar_client_q;
  logic [  ADDR_W-1:0]              ar_addr_q;
  logic [         7:0]              ar_len_q;
  logic                             ar_load;

  assign ar_load = !ar_valid_q || m_arready;

  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      eligible[c] = req_valid[c] && (outstanding[c] < COUNT_W'(OUTSTANDING_MAX)) && !flush
          && ar_load;
    end
  end

  // Search from the client after the last winner, wrapping once
  always_comb begin
    logic [CLIENT_W:0] index;
    winner    = last_winner;
    any_grant = 1'b0;
    for (int step = CLIENTS; step >= 1; step--) begin
      index = (CLIENT_W + 1)'(last_winner) + (CLIENT_W + 1)'(step);
      if (index >= (CLIENT_W + 1)'(CLIENTS)) begin
        index = index - (CLIENT_W + 1)'(CLIENTS);
      end
      if (eligible[index[CLIENT_W-1:0]]) begin
        winner    = index[CLIENT_W-1:0];
        any_grant = 1'b1;
      end
    end
  end

  always_comb begin
    grant = '0;
    if (any_grant) begin
      grant[winner] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_q  <= 1'b0;
      last_winner <= CLIENT_W'(CLIENTS - 1);
    end else begin
      if (any_grant) begin
        ar_valid_q  <= 1'b1;
        last_winner <= winner;
      end else if (m_arready) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (any_grant) begin
      ar_client_q <= winner;
      ar_addr_q   <= req_addr[winner];
      ar_len_q    <= req_len[winner];
    end
  end

  assign m_arvalid = rst_n && ar_valid_q;
  assign m_arid    = AXI_ID_W'(ar_client_q);
  assign m_araddr  = ar_addr_q;
  assign m_arlen   = ar_len_q;
  assign m_arsize  = AXI_SIZE_16B;
  assign m_arburst = AXI_BURST_INCR;
  assign m_arlock  = 1'b0;
  assign m_arcache = 4'd0;
  assign m_arprot  = 3'd0;
  assign m_arqos   = 4'd0;

  // ---------------------------------------------------------------------------
  // Read data routing
  // ---------------------------------------------------------------------------

  logic selected_rready;

  always_comb begin
    selected_rready = 1'b1;
    for (int c = 0; c < CLIENTS; c++) begin
      r_hit[c] = m_rvalid && (m_rid == AXI_ID_W'(c));
      if (r_hit[c]) begin
        selected_rready = client_rready[c];
      end
    end
  end

  // Data is taken during a flush even from a client that has dropped its
  // buffer, so the port always drains.
  assign m_rready = rst_n && (flush || selected_rready);

  // ---------------------------------------------------------------------------
  // Outstanding bursts
  // ---------------------------------------------------------------------------

  logic [CLIENTS-1:0] burst_done;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_count
    assign burst_done[c] = r_hit[c] && m_rready && m_rlast;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        outstanding[c] <= '0;
      end else begin
        outstanding[c] <= outstanding[c] + COUNT_W'(grant[c]) - COUNT_W'(burst_done[c]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Addresses offered during a flush
  // ---------------------------------------------------------------------------

  // An address still offered when a flush starts is accepted here and never
  // reaches the port, so nothing is issued after an abort. Its client gets a
  // burst of zero beats with OKAY after its real bursts have returned,
  // because every client counts the beats it asked for.
  for (genvar c = 0; c < CLIENTS; c++) begin : g_sink
    assign sink_take[c] = flush && req_valid[c] && !sink_busy[c];
    assign sink_send[c] = sink_busy[c] && (outstanding[c] == '0) && !r_hit[c];
    assign sink_last[c] = (sink_beat[c] == sink_len[c]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sink_busy[c] <= 1'b0;
        sink_beat[c] <= '0;
      end else if (sink_take[c]) begin
        sink_busy[c] <= 1'b1;
        sink_beat[c] <= '0;
      end else if (sink_send[c]) begin
        sink_beat[c] <= sink_beat[c] + 8'd1;
        if (sink_last[c]) begin
          sink_busy[c] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (sink_take[c]) begin
        sink_len[c] <= req_len[c];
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
      err_valid <= m_rvalid && m_rready && m_rresp[1];
      err_id    <= m_rid;
    end
  end

  assign idle = !ar_valid_q && (outstanding == '0) && (sink_busy == '0) && (req_valid == '0);

endmodule
