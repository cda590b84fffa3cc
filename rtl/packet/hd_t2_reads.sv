// =============================================================================
// hd_t2_reads.sv
// Port B readers of the real run
// =============================================================================

module hd_t2_reads
  import hd_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                flush,
    input  logic                                loading,
    // summaries at set-up, pass entries later
    input  logic                                entry_req_valid,
    output logic                                entry_req_ready,
    input  logic               [    ADDR_W-1:0] entry_req_addr,
    input  logic               [     LEN_W-1:0] entry_req_bytes,
    // requests of the read-ahead: pass entries, code bytes, body ends
    input  logic                                ahead_req_valid,
    output logic                                ahead_req_ready,
    input  logic               [    ADDR_W-1:0] ahead_req_addr,
    input  logic               [     LEN_W-1:0] ahead_req_bytes,
    input  logic                                ahead_req_body,
    input  logic                                ahead_req_end,
    output logic                                entry_valid,
    input  logic                                entry_ready,
    output logic               [AXI_DATA_W-1:0] entry_data,
    output logic               [           3:0] entry_lo,
    output logic               [           4:0] entry_count,
    output logic                                body_valid,
    input  logic                                body_ready,
    output logic               [AXI_DATA_W-1:0] body_data,
    output logic               [           3:0] body_lo,
    output logic               [           4:0] body_count,
    output logic                                body_last,
    // body reads in request order, an end mark after each body
    output logic                                order_valid,
    input  logic                                order_ready,
    output logic                                order_end,
           hd_axi_rd_if.client                  axi
);

  // ---------------------------------------------------------------------------
  // Port sharing
  // ---------------------------------------------------------------------------

  // Two readers share the port: one for summaries and pass entries, one for
  // code bytes. Port B returns the bursts of the stage in issue order, so
  // each beat goes to the reader of the oldest open burst, and the pass
  // entries of the next packets never wait behind a body.
  hd_axi_rd_if rd_entries ();
  hd_axi_rd_if rd_body ();

  localparam int unsigned BURSTS = 64;

  logic ar_body;
  logic ar_lock;
  logic ar_sel;
  logic ar_room;
  logic ar_fire;
  logic r_body;
  logic r_fire;

  assign ar_sel  = ar_lock ? ar_body : !rd_entries.arvalid;
  assign ar_fire = axi.arvalid && axi.arready;
  assign r_fire  = axi.rvalid && axi.rready;

  always_comb begin
    axi.arvalid = ar_room && (ar_sel ? rd_body.arvalid : rd_entries.arvalid);
    axi.araddr  = ar_sel ? rd_body.araddr : rd_entries.araddr;
    axi.arlen   = ar_sel ? rd_body.arlen : rd_entries.arlen;
  end

  assign rd_entries.arready = ar_room && !ar_sel && axi.arready;
  assign rd_body.arready    = ar_room && ar_sel && axi.arready;

  // an offered burst stays selected until it is taken
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      ar_lock <= 1'b0;
      ar_body <= 1'b0;
    end else begin
      ar_lock <= axi.arvalid && !axi.arready;
      ar_body <= ar_sel;
    end
  end

  logic bursts_valid;
  logic bursts_ready;

  hd_fifo #(
      .WIDTH(1),
      .DEPTH(BURSTS)
  ) u_bursts (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (ar_fire),
      .in_ready (ar_room),
      .in_data  (ar_sel),
      .out_valid(bursts_valid),
      .out_ready(bursts_ready),
      .out_data (r_body),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign bursts_ready = r_fire && axi.rlast;

  always_comb begin
    rd_entries.rvalid = axi.rvalid && bursts_valid && !r_body;
    rd_body.rvalid    = axi.rvalid && bursts_valid && r_body;
    rd_entries.rdata  = axi.rdata;
    rd_body.rdata     = axi.rdata;
    rd_entries.rresp  = axi.rresp;
    rd_body.rresp     = axi.rresp;
    rd_entries.rlast  = axi.rlast;
    rd_body.rlast     = axi.rlast;
    axi.rready        = r_body ? rd_body.rready : rd_entries.rready;
  end

  // ---------------------------------------------------------------------------
  // Summaries and pass entries
  // ---------------------------------------------------------------------------

  // each read's last beat is known to its consumer
  /* verilator lint_off UNUSEDSIGNAL */
  logic entry_last;
  /* verilator lint_on UNUSEDSIGNAL */

  // Summaries and a block's pass entries, at most 255 of eight bytes, and
  // a block's code bytes, at most 31,168, keep 16 bits of byte count.
  localparam int unsigned READ_BYTES_W = 16;

  // room for the eight bursts of 16 beats that port B keeps open
  hd_t2_fetch #(
      .DEPTH   (256),
      .REQUESTS(16),
      .RAM     (1'b1),
      .BYTES_W (READ_BYTES_W)
  ) u_fetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .req_valid(entry_req_valid),
      .req_ready(entry_req_ready),
      .req_addr (entry_req_addr),
      .req_bytes(entry_req_bytes),
      .out_valid(entry_valid),
      .out_ready(entry_ready),
      .out_data (entry_data),
      .out_lo   (entry_lo),
      .out_count(entry_count),
      .out_last (entry_last),
      .axi      (rd_entries)
  );

  // ---------------------------------------------------------------------------
  // Code bytes
  // ---------------------------------------------------------------------------

  // Bodies are gathered with enough bursts in flight to cover the read
  // latency.
  localparam int unsigned BODY_BEATS = 128;
  localparam int unsigned BODY_READS = 16;

  logic body_req_valid;
  logic body_req_ready;

  hd_t2_fetch #(
      .DEPTH   (BODY_BEATS),
      .REQUESTS(BODY_READS),
      .RAM     (1'b1),
      .BYTES_W (READ_BYTES_W)
  ) u_body (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .req_valid(body_req_valid),
      .req_ready(body_req_ready),
      .req_addr (ahead_req_addr),
      .req_bytes(ahead_req_bytes),
      .out_valid(body_valid),
      .out_ready(body_ready),
      .out_data (body_data),
      .out_lo   (body_lo),
      .out_count(body_count),
      .out_last (body_last),
      .axi      (rd_body)
  );

  // The body reads in request order, with the end of each body among them,
  // which reads nothing.
  localparam int unsigned READS = 2 * BODY_READS;

  logic order_in_ready;

  assign ahead_req_ready = !loading && (ahead_req_body ?
                                        order_in_ready && (ahead_req_end || body_req_ready) :
                                        entry_req_ready);
  assign body_req_valid  = ahead_req_valid && ahead_req_body && !ahead_req_end && order_in_ready &&
                           !loading;

  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo #(
      .WIDTH(1),
      .DEPTH(READS)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (ahead_req_valid && ahead_req_ready && ahead_req_body),
      .in_ready (order_in_ready),
      .in_data  (ahead_req_end),
      .out_valid(order_valid),
      .out_ready(order_ready),
      .out_data (order_end),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
