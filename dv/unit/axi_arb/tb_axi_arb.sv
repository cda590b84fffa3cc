// =============================================================================
// tb_axi_arb.sv
// Random traffic test of both AXI arbiters
// =============================================================================

module tb_axi_arb;

  import hd_axi_pkg::*;

  logic port_a_done;
  logic port_b_done;

  // Port A shape: two readers, one writer
  axi_arb_env #(
      .NAME      ("port A"),
      .RD_CLIENTS(2),
      .WR_CLIENTS(1),
      .RD_LIMIT  (8),
      .WR_LIMIT  (8),
      .WR_MAP    (identity_id_map())
  ) u_port_a (
      .done(port_a_done)
  );

  // Port B shape with four lanes and the codestream writer on ID 16
  axi_arb_env #(
      .NAME      ("port B"),
      .RD_CLIENTS(3),
      .WR_CLIENTS(5),
      .RD_LIMIT  (8),
      .WR_LIMIT  (4),
      .WR_MAP    (port_b_write_id_map(4)),
      .SEED_SHIFT(1000)
  ) u_port_b (
      .done(port_b_done)
  );

  initial begin
    while (!(port_a_done === 1'b1 && port_b_done === 1'b1)) #10;
    $display("TEST PASSED");
    $finish;
  end

endmodule

module axi_arb_env
  import hd_pkg::*;
  import hd_axi_pkg::*;
#(
    parameter string       NAME       = "port",
    parameter int unsigned RD_CLIENTS = 3,
    parameter int unsigned WR_CLIENTS = 5,
    parameter int unsigned RD_LIMIT   = 8,
    parameter int unsigned WR_LIMIT   = 4,
    parameter hd_id_map_t  WR_MAP     = identity_id_map(),
    parameter int unsigned SEED_SHIFT = 0
) (
    output logic done
);

  localparam int unsigned WATCHDOG = 400000;

  // ---------------------------------------------------------------------------
  // Clock, reset and knobs
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n;
  logic flush;
  int   seed;
  int   bursts;
  int   error_pct;
  int   flush_at;
  int   streak_pct;
  int   max_len;
  bit   full_rate;
  int   cycle = 0;

  always #5 clk = !clk;

  function automatic bit chance(int pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] pattern(int client, logic [ADDR_W-1:0] addr);
    logic [AXI_DATA_W-1:0] value;
    value = {4{addr ^ 32'(client * 32'h9e3779b9)}};
    return value ^ {AXI_DATA_W{addr[4]}};
  endfunction

  // 16-byte aligned and inside one 4 KB page for the whole burst
  function automatic logic [ADDR_W-1:0] legal_address(int len);
    logic [ADDR_W-1:0] page;
    page = $urandom & 32'h00ff_f000;
    return page | ADDR_W'(16 * ($urandom % (256 - len)));
  endfunction

  function automatic void fail(string why);
    $display("TEST FAILED: %s: %s (cycle %0d)", NAME, why, cycle);
    $fatal(1, why);
  endfunction

  // ---------------------------------------------------------------------------
  // Devices under test
  // ---------------------------------------------------------------------------

  hd_axi_rd_if rd_client[RD_CLIENTS] ();
  hd_axi_wr_if wr_client[WR_CLIENTS] ();

  logic                  arvalid;
  logic                  arready;
  logic [  AXI_ID_W-1:0] arid;
  logic [    ADDR_W-1:0] araddr;
  logic [           7:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic                  arlock;
  logic [           3:0] arcache;
  logic [           2:0] arprot;
  logic [           3:0] arqos;
  logic                  rvalid;
  logic                  rready;
  logic [  AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;
  logic                  rd_err_valid;
  logic [  AXI_ID_W-1:0] rd_err_id;
  logic                  rd_idle;

  logic                  awvalid;
  logic                  awready;
  logic [  AXI_ID_W-1:0] awid;
  logic [    ADDR_W-1:0] awaddr;
  logic [           7:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic                  awlock;
  logic [           3:0] awcache;
  logic [           2:0] awprot;
  logic [           3:0] awqos;
  logic                  wvalid;
  logic                  wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  bvalid;
  logic                  bready;
  logic [  AXI_ID_W-1:0] bid;
  logic [           1:0] bresp;
  logic                  wr_err_valid;
  logic [  AXI_ID_W-1:0] wr_err_id;
  logic                  wr_idle;

  hd_axi_rd_arb #(
      .CLIENTS        (RD_CLIENTS),
      .OUTSTANDING_MAX(RD_LIMIT)
  ) u_rd_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .client   (rd_client),
      .m_arvalid(arvalid),
      .m_arready(arready),
      .m_arid   (arid),
      .m_araddr (araddr),
      .m_arlen  (arlen),
      .m_arsize (arsize),
      .m_arburst(arburst),
      .m_arlock (arlock),
      .m_arcache(arcache),
      .m_arprot (arprot),
      .m_arqos  (arqos),
      .m_rvalid (rvalid),
      .m_rready (rready),
      .m_rid    (rid),
      .m_rdata  (rdata),
      .m_rresp  (rresp),
      .m_rlast  (rlast),
      .err_valid(rd_err_valid),
      .err_id   (rd_err_id),
      .idle     (rd_idle)
  );

  hd_axi_wr_arb #(
      .CLIENTS        (WR_CLIENTS),
      .OUTSTANDING_MAX(WR_LIMIT),
      .ID_MAP         (WR_MAP)
  ) u_wr_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .client   (wr_client),
      .m_awvalid(awvalid),
      .m_awready(awready),
      .m_awid   (awid),
      .m_awaddr (awaddr),
      .m_awlen  (awlen),
      .m_awsize (awsize),
      .m_awburst(awburst),
      .m_awlock (awlock),
      .m_awcache(awcache),
      .m_awprot (awprot),
      .m_awqos  (awqos),
      .m_wvalid (wvalid),
      .m_wready (wready),
      .m_wdata  (wdata),
      .m_wstrb  (wstrb),
      .m_wlast  (wlast),
      .m_bvalid (bvalid),
      .m_bready (bready),
      .m_bid    (bid),
      .m_bresp  (bresp),
      .err_valid(wr_err_valid),
      .err_id   (wr_err_id),
      .idle     (wr_idle)
  );

  // ---------------------------------------------------------------------------
  // Read clients
  // ---------------------------------------------------------------------------

  // A burst accepted during a flush never reaches the port, and the arbiter
  // answers it with zero data and OKAY.
  typedef struct {
    logic [ADDR_W-1:0] addr;
    int                len;
    bit                sunk;
  } burst_t;

  int sunk_bursts;

  int rd_done[RD_CLIENTS];
  int rd_sent[RD_CLIENTS];
  int rd_errors_seen;

  for (genvar c = 0; c < RD_CLIENTS; c++) begin : g_rd
    burst_t issued[$];
    int     beat;

    assign rd_client[c].rready = 1'b1;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rd_client[c].arvalid <= 1'b0;
        issued.delete();
        beat = 0;
      end else begin
        // an offered address stays up through a flush, and nothing new starts
        if (rd_client[c].arvalid && rd_client[c].arready) begin
          issued.push_back('{rd_client[c].araddr, int'(rd_client[c].arlen), flush});
          rd_client[c].arvalid <= 1'b0;
          rd_sent[c]++;
          if (flush) sunk_bursts++;
        end else if (!rd_client[c].arvalid && !flush && rd_sent[c] < bursts && chance(30)) begin
          int len;
          len = int'($urandom % 16);
          rd_client[c].arvalid <= 1'b1;
          rd_client[c].araddr  <= legal_address(len);
          rd_client[c].arlen   <= 8'(len);
        end
        if (rd_client[c].rvalid) begin
          if (issued.size() == 0) fail($sformatf("read data for idle client %0d", c));
          if (issued[0].sunk && (rd_client[c].rdata !== '0 || rd_client[c].rresp !== AXI_RESP_OKAY))
            fail($sformatf("answer to a flushed read on client %0d", c));
          if (!issued[0].sunk && rd_client[c].rdata !== pattern(c, issued[0].addr + 32'(16 * beat)))
            fail($sformatf("read data mismatch on client %0d", c));
          if (rd_client[c].rlast !== (beat == issued[0].len))
            fail($sformatf("RLAST misplaced on client %0d", c));
          if (rd_client[c].rresp[1]) rd_errors_seen++;
          if (rd_client[c].rlast) begin
            void'(issued.pop_front());
            beat = 0;
            rd_done[c]++;
          end else begin
            beat++;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write clients
  // ---------------------------------------------------------------------------

  int wr_done[WR_CLIENTS];
  int wr_sent[WR_CLIENTS];
  int wr_errors_seen;

  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_wr
    burst_t pending[$];
    int     beat;

    assign wr_client[c].bready = 1'b1;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wr_client[c].awvalid <= 1'b0;
        wr_client[c].wvalid  <= 1'b0;
        pending.delete();
        beat = 0;
      end else begin
        // every accepted burst gets its beats, in a flush too, and a streak
        // keeps AWVALID high with the next address
        if (wr_client[c].awvalid && wr_client[c].awready) begin
          pending.push_back('{wr_client[c].awaddr, int'(wr_client[c].awlen), flush});
          wr_sent[c]++;
          if (flush) sunk_bursts++;
          if (!flush && wr_sent[c] < bursts && chance(streak_pct)) begin
            int len;
            len = int'($urandom % max_len);
            wr_client[c].awaddr <= legal_address(len) | 32'h0100_0000;
            wr_client[c].awlen  <= 8'(len);
          end else begin
            wr_client[c].awvalid <= 1'b0;
          end
        end else if (!wr_client[c].awvalid && !flush && wr_sent[c] < bursts && chance(30)) begin
          int len;
          len = int'($urandom % max_len);
          wr_client[c].awvalid <= 1'b1;
          wr_client[c].awaddr  <= legal_address(len) | 32'h0100_0000;
          wr_client[c].awlen   <= 8'(len);
        end

        // data beats of the oldest accepted burst
        if (wr_client[c].wvalid && wr_client[c].wready) begin
          if (beat == pending[0].len) begin
            void'(pending.pop_front());
            beat = 0;
          end else begin
            beat++;
          end
        end
        if (pending.size() != 0 && (full_rate || chance(70))) begin
          wr_client[c].wvalid <= 1'b1;
          wr_client[c].wdata  <= pattern(c, pending[0].addr + 32'(16 * beat));
          wr_client[c].wstrb  <= '1;
          wr_client[c].wlast  <= (beat == pending[0].len);
        end else if (!(wr_client[c].wvalid && !wr_client[c].wready)) begin
          wr_client[c].wvalid <= 1'b0;
        end
        if (wr_client[c].bvalid) begin
          wr_done[c]++;
          if (wr_done[c] > wr_sent[c]) fail($sformatf("write response for idle client %0d", c));
          if (wr_client[c].bresp[1]) wr_errors_seen++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Memory slave with out-of-order responses across IDs
  // ---------------------------------------------------------------------------

  typedef struct {
    int                id;
    logic [ADDR_W-1:0] addr;
    int                len;
    logic [1:0]        resp;
    int                due;
  } slave_burst_t;

  slave_burst_t rd_queue         [32] [$];
  slave_burst_t aw_queue         [ $];
  slave_burst_t b_queue          [32] [$];
  slave_burst_t r_current;
  bit           r_active;
  int           r_beat;
  int           w_beat;
  int           rd_errors_sent;
  int           wr_errors_sent;
  int           rd_error_reports;
  int           wr_error_reports;
  int           zero_beats;
  int           port_beats;
  int           first_beat = -1;
  int           last_beat;
  int           rd_started       [32];

  function automatic logic [1:0] random_resp();
    if (chance(error_pct)) return chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    return chance(10) ? AXI_RESP_EXOKAY : AXI_RESP_OKAY;
  endfunction

  function automatic int client_of(int id);
    for (int c = 0; c < WR_CLIENTS; c++) begin
      if (int'(WR_MAP[c]) == id) return c;
    end
    return -1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      r_active = 0;
      w_beat   = 0;
      for (int i = 0; i < 32; i++) begin
        rd_queue[i].delete();
        b_queue[i].delete();
      end
      aw_queue.delete();
    end else begin
      // read address
      if (arvalid && arready) begin
        if (arid >= RD_CLIENTS) fail("ARID outside the client range");
        if (arsize != AXI_SIZE_16B || arburst != AXI_BURST_INCR || arlock || arcache != 0 ||
            arprot != 0 || arqos != 0)
          fail("AR attributes");
        rd_queue[arid].push_back('{int'(arid), araddr, int'(arlen), random_resp(),
                                 cycle + 2 + int'($urandom % 40)});
      end
      arready <= chance(60);

      // read data
      if (rvalid && rready) begin
        if (rresp[1]) rd_errors_sent++;
        if (r_beat == r_current.len) begin
          r_active = 0;
        end else begin
          r_beat++;
        end
      end
      if (!r_active) begin
        int pick;
        int start;
        pick  = -1;
        start = int'($urandom % 32);
        for (int i = 0; i < 32; i++) begin
          int id;
          id = (start + i) % 32;
          if (pick < 0 && rd_queue[id].size() != 0 && rd_queue[id][0].due <= cycle) pick = id;
        end
        if (pick >= 0) begin
          r_current = rd_queue[pick].pop_front();
          r_active  = 1;
          r_beat    = 0;
        end
      end
      if (rvalid && !rready) begin
        // hold
      end else if (r_active && chance(75)) begin
        rvalid <= 1'b1;
        rid    <= AXI_ID_W'(r_current.id);
        rdata  <= pattern(r_current.id, r_current.addr + 32'(16 * r_beat));
        rresp  <= r_current.resp;
        rlast  <= (r_beat == r_current.len);
      end else begin
        rvalid <= 1'b0;
      end

      // write address and data
      if (awvalid && awready) begin
        if (client_of(int'(awid)) < 0) fail("AWID outside the map");
        if (awsize != AXI_SIZE_16B || awburst != AXI_BURST_INCR || awlock || awcache != 0 ||
            awprot != 0 || awqos != 0)
          fail("AW attributes");
        aw_queue.push_back('{int'(awid), awaddr, int'(awlen), random_resp(), 0});
      end
      awready <= full_rate || chance(60);
      if (wvalid && wready) begin
        slave_burst_t head;
        port_beats++;
        if (first_beat < 0) first_beat = cycle;
        last_beat = cycle;
        if (aw_queue.size() == 0) fail("W beat ahead of its address at the checkpoint");
        head = aw_queue[0];
        if (wstrb == '0) begin
          zero_beats++;
        end else if (wstrb != '1 || wdata !== pattern(
                client_of(head.id), head.addr + 32'(16 * w_beat)
            ))
          fail($sformatf("write data mismatch for ID %0d", head.id));
        if (wlast !== (w_beat == head.len)) fail("WLAST misplaced");
        if (wlast) begin
          head.due = cycle + 1 + (full_rate ? 0 : int'($urandom % 30));
          b_queue[head.id].push_back(head);
          void'(aw_queue.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      // W is held until its address has arrived, so every beat has a burst
      wready <= (full_rate || chance(70)) && (aw_queue.size() != 0);

      // write response
      if (bvalid && bready) begin
        bvalid <= 1'b0;
      end
      if (!bvalid || bready) begin
        int pick;
        int start;
        pick  = -1;
        start = int'($urandom % 32);
        for (int i = 0; i < 32; i++) begin
          int id;
          id = (start + i) % 32;
          if (pick < 0 && b_queue[id].size() != 0 && b_queue[id][0].due <= cycle) pick = id;
        end
        if (pick >= 0 && (full_rate || chance(60))) begin
          slave_burst_t done;
          done = b_queue[pick].pop_front();
          bvalid <= 1'b1;
          bid    <= AXI_ID_W'(done.id);
          bresp  <= done.resp;
          if (done.resp[1]) wr_errors_sent++;
        end else begin
          bvalid <= 1'b0;
        end
      end
      if (rd_err_valid) rd_error_reports++;
      if (wr_err_valid) wr_error_reports++;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      for (int c = 0; c < RD_CLIENTS; c++)
      $display("rd %0d sent %0d done %0d", c, rd_sent[c], rd_done[c]);
      for (int c = 0; c < WR_CLIENTS; c++)
      $display("wr %0d sent %0d done %0d", c, wr_sent[c], wr_done[c]);
      fail("watchdog");
    end
  end

  function automatic int total_done();
    int sum;
    sum = 0;
    for (int c = 0; c < RD_CLIENTS; c++) sum += rd_done[c];
    for (int c = 0; c < WR_CLIENTS; c++) sum += wr_done[c];
    return sum;
  endfunction

  initial begin
    done = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("bursts=%d", bursts)) bursts = 200;
    if (!$value$plusargs("errors=%d", error_pct)) error_pct = 0;
    if (!$value$plusargs("flush_at=%d", flush_at)) flush_at = 0;
    full_rate = $test$plusargs("full_rate");
    if (!$value$plusargs("streak=%d", streak_pct)) streak_pct = full_rate ? 100 : 0;
    if (!$value$plusargs("max_len=%d", max_len)) max_len = 16;
    void'($urandom(seed + SEED_SHIFT));
    rst_n = 1'b0;
    flush = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    if (flush_at != 0) begin
      repeat (flush_at) @(posedge clk);
      flush <= 1'b1;
      while (!(rd_idle && wr_idle)) @(posedge clk);
      repeat (3) @(posedge clk);
      if (!(rd_idle && wr_idle)) fail("idle dropped during flush");
      flush <= 1'b0;
      $display("%s: flush drained, %0d offered bursts answered by the arbiter", NAME, sunk_bursts);
    end

    while (total_done() != (RD_CLIENTS + WR_CLIENTS) * bursts) @(posedge clk);
    repeat (5) @(posedge clk);
    if (!(rd_idle && wr_idle)) fail("arbiters not idle at the end");
    if (zero_beats != 0) fail("beats without strobes on the port");
    if (rd_errors_seen != rd_errors_sent) fail("read error count at the clients");
    if (rd_error_reports != rd_errors_sent) fail("read error reports missing");
    if (wr_error_reports != wr_errors_sent) fail("write error reports");
    $display("%s: reads %0d, writes %0d, read error beats %0d, write errors %0d", NAME,
             RD_CLIENTS * bursts, WR_CLIENTS * bursts, rd_errors_sent, wr_errors_sent);

    // With an always-ready slave the write port carries a beat every clock
    if (full_rate) begin
      real rate;
      rate = real'(port_beats) / real'(last_beat - first_beat + 1);
      $display("%s: %0d write beats in %0d clocks (%.3f a clock)", NAME, port_beats,
               last_beat - first_beat + 1, rate);
      if (rate < 0.9) fail("write beats below 0.9 a clock at full rate");
    end
    done = 1'b1;
  end

endmodule
