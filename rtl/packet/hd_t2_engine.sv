// =============================================================================
// hd_t2_engine.sv
// Packet sequencer of the real run
// =============================================================================

module hd_t2_engine
  import hd_pkg::*;
  import hd_t2_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           flush,
    input  logic                                           start,
    input  hd_job_t                                        job,
    input  hd_slot_layout_t                                layout,
    input  logic               [LAYERS_MAX-1:0]            every_pass,
    input  logic               [LAYERS_MAX-1:0][SLOPE_W:0] threshold,
    output logic               [           3:0]            fill_layer,
    output logic               [   BLOCK_W-1:0]            fill_block,
    output logic                                           fill_take,
    input  logic                                           fill_hit,
    input  logic               [    PASS_W-1:0]            fill_passes,
    input  logic               [     LEN_W-1:0]            fill_bytes,
    output logic                                           busy,
    output logic               [    PART_W-1:0]            parts,
    output logic               [ PARTS_MAX-1:0][     31:0] part_bytes,
    output logic               [LAYERS_MAX-1:0][     31:0] layer_bytes,
    output logic                                           out_valid,
    input  logic                                           out_ready,
    output logic               [AXI_DATA_W-1:0]            out_data,
    output logic               [           4:0]            out_count,
    output logic                                           out_part_start,
           hd_axi_rd_if.client                             axi
);

  // The tile is set up (band table, block summaries, node clear), then the
  // layout walks and the packets run as one stream of walk steps through
  // the read-ahead, the block step and the header coder. Nothing waits for
  // a walk to drain: a step that reads a block waits only for the steps of
  // the same block before it.
  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SETUP,
    ST_RUN,
    ST_PARTS,
    ST_CLEAN
  } state_e;

  state_e                                      state;
  logic                                        loading;
  hd_job_t                                     job_q;
  // the coefficient region of the slot is not read by this stage
  /* verilator lint_off UNUSEDSIGNAL */
  hd_slot_layout_t                             layout_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [LAYERS_MAX-1:0]            every_q;
  logic            [LAYERS_MAX-1:0][SLOPE_W:0] threshold_q;

  // ---------------------------------------------------------------------------
  // Geometry, packet order and walk steps
  // ---------------------------------------------------------------------------

  logic                       geom_started;
  logic                       geom_ready;
  logic                       pre;
  logic                       iter_start_pre;
  logic                       iter_start_pkt;
  logic                       iter_advance;
  logic                       iter_ready;
  logic                       iter_done;
  logic          [COMP_W-1:0] it_comp;
  logic          [ RES_W-1:0] it_res;
  logic          [       4:0] it_layer;
  logic          [GRID_W-1:0] it_px;
  logic          [GRID_W-1:0] it_py;
  // the precinct index is kept for packet traces
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [PREC_W-1:0] it_prec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [       1:0] sel_band;
  hd_band_grid_t              band;
  hd_res_grid_t               res;
  logic          [PART_W-1:0] it_bin;

  hd_t2_geom u_geom (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .start   (state == ST_SETUP && !geom_started),
      .job     (job_q),
      .ready   (geom_ready),
      .sel_comp(it_comp),
      .sel_res (it_res),
      .sel_band(sel_band),
      .band    (band),
      .res     (res)
  );

  hd_t2_iter #(
      .DRY(1'b0)
  ) u_iter (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .job      (job_q),
      .res      (res),
      .start_pre(iter_start_pre),
      .start_pkt(iter_start_pkt),
      .advance  (iter_advance),
      .ready    (iter_ready),
      .done     (iter_done),
      .it_comp  (it_comp),
      .it_res   (it_res),
      .it_layer (it_layer),
      .it_px    (it_px),
      .it_py    (it_py),
      .it_prec  (it_prec)
  );

  // tile-parts as the split rule of the job gives
  assign it_bin = !job_q.tp_split ? '0 :
                  (job_q.prog == PROG_LRCP) ? PART_W'(it_layer) :
                  (job_q.prog == PROG_CPRL) ? PART_W'(it_comp) :
                  (job_q.prog == PROG_PCRL) ? '0 : PART_W'(it_res);

  logic        step_valid;
  logic        step_ready;
  hd_t2_step_t step;
  logic        skip_valid;
  logic [3:0]  skip_tag;
  logic        walk_busy;

  hd_t2_walk u_walk (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .job       (job_q),
      .in_valid  (state == ST_RUN && iter_ready),
      .in_ready  (iter_advance),
      .in_layout (pre),
      .in_comp   (it_comp),
      .in_layer  (it_layer[3:0]),
      .in_bin    (it_bin),
      .in_px     (it_px),
      .in_py     (it_py),
      .in_single (it_res == '0),
      .sel_band  (sel_band),
      .band      (band),
      .out_valid (step_valid),
      .out_ready (step_ready),
      .out       (step),
      .skip_valid(skip_valid),
      .skip_tag  (skip_tag),
      .busy      (walk_busy)
  );

  // ---------------------------------------------------------------------------
  // Header coder, block state and reader
  // ---------------------------------------------------------------------------

  hd_t2_contrib_if contrib ();
  hd_t2_hdr_if hdr ();

  logic hdr_idle;

  hd_t2_coder #(
      .DRY  (1'b0),
      .TRIAL(1'b0)
  ) u_hdr (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(flush),
      .in   (contrib),
      .out  (hdr)
  );

  assign hdr_idle = hdr.idle;

  logic                       blk_rd_en;
  logic         [BLOCK_W-1:0] blk_rd_addr;
  hd_t2_state_t               blk_rd_data;
  logic                       blk_wr_en;
  logic         [BLOCK_W-1:0] blk_wr_addr;
  hd_t2_state_t               blk_wr_data;

  hd_ram_2p #(
      .WIDTH($bits(hd_t2_state_t)),
      .DEPTH(BLOCKS_MAX)
  ) u_blocks (
      .clk    (clk),
      .rd_en  (blk_rd_en),
      .rd_addr(blk_rd_addr),
      .rd_data(blk_rd_data),
      .wr_en  (blk_wr_en),
      .wr_addr(blk_wr_addr),
      .wr_data(blk_wr_data),
      .wr_mask('1)
  );

  logic                  ahead_req_valid;
  logic                  ahead_req_ready;
  logic [    ADDR_W-1:0] ahead_req_addr;
  logic [     LEN_W-1:0] ahead_req_bytes;
  logic                  ahead_req_body;
  logic                  ahead_req_end;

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

  assign ar_sel   = ar_lock ? ar_body : !rd_entries.arvalid;
  assign ar_fire  = axi.arvalid && axi.arready;
  assign r_fire   = axi.rvalid && axi.rready;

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

  // summaries and pass entries
  logic                  fetch_req_valid;
  logic                  fetch_req_ready;
  logic [    ADDR_W-1:0] fetch_req_addr;
  logic [     LEN_W-1:0] fetch_req_bytes;
  logic                  fetch_valid;
  logic                  fetch_ready;
  logic [AXI_DATA_W-1:0] fetch_data;
  logic [           3:0] fetch_lo;
  logic [           4:0] fetch_count;
  // each read's last beat is known to its consumer
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  fetch_last;
  /* verilator lint_on UNUSEDSIGNAL */

  hd_t2_fetch #(
      .DEPTH   (64),
      .REQUESTS(16),
      .RAM     (1'b1)
  ) u_fetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .req_valid(fetch_req_valid),
      .req_ready(fetch_req_ready),
      .req_addr (fetch_req_addr),
      .req_bytes(fetch_req_bytes),
      .out_valid(fetch_valid),
      .out_ready(fetch_ready),
      .out_data (fetch_data),
      .out_lo   (fetch_lo),
      .out_count(fetch_count),
      .out_last (fetch_last),
      .axi      (rd_entries)
  );

  // Bodies are gathered with enough bursts in flight to cover the read
  // latency.
  localparam int unsigned BODY_BEATS = 128;
  localparam int unsigned BODY_READS = 16;

  logic                  body_req_valid;
  logic                  body_req_ready;
  logic                  body_valid;
  logic                  body_ready;
  logic [AXI_DATA_W-1:0] body_data;
  logic [           3:0] body_lo;
  logic [           4:0] body_count;
  logic                  body_last;

  hd_t2_fetch #(
      .DEPTH   (BODY_BEATS),
      .REQUESTS(BODY_READS),
      .RAM     (1'b1)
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

  logic                  rq_in_ready;
  logic                  rq_valid;
  logic                  rq_ready;
  logic                  rq_end;
  logic                  body_mark;
  logic                  body_read;

  assign ahead_req_ready = !loading && (ahead_req_body ? rq_in_ready && (ahead_req_end || body_req_ready) :
                                        fetch_req_ready);
  assign body_req_valid  = ahead_req_valid && ahead_req_body && !ahead_req_end && rq_in_ready &&
                           !loading;

  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo #(
      .WIDTH(1),
      .DEPTH(READS)
  ) u_reads (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (ahead_req_valid && ahead_req_ready && ahead_req_body),
      .in_ready (rq_in_ready),
      .in_data  (ahead_req_end),
      .out_valid(rq_valid),
      .out_ready(rq_ready),
      .out_data (rq_end),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign body_mark = rq_valid && rq_end;
  assign body_read = rq_valid && !rq_end;

  // ---------------------------------------------------------------------------
  // Tile set-up
  // ---------------------------------------------------------------------------

  logic            [ BLOCK_W:0] load_issued;
  logic            [ BLOCK_W:0] load_done;
  logic            [ADDR_W-1:0] load_addr;
  logic                         clear_sent;
  logic                         nodes_clean;
  // only the pass count, zero bit-planes and length of a summary are needed
  /* verilator lint_off UNUSEDSIGNAL */
  hd_blk_summary_t              summary;
  /* verilator lint_on UNUSEDSIGNAL */

  assign summary = hd_blk_summary_t'(fetch_data);
  assign loading = state == ST_SETUP;

  // checked against the pass-table size by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic summary_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign summary_valid = loading && fetch_valid;

  // ---------------------------------------------------------------------------
  // Read-ahead and block steps
  // ---------------------------------------------------------------------------

  logic                        ahead_busy;
  logic                        item_valid;
  logic                        item_ready;
  hd_t2_entry_t                item;
  logic                        step_contrib_valid;
  hd_contrib_t                 step_contrib;
  logic                        step_nonempty;
  logic          [       15:0] step_packet;
  logic                        step_wr_en;
  logic          [BLOCK_W-1:0] step_wr_addr;
  hd_t2_state_t                step_wr_data;
  logic                        step_take;
  logic                        step_busy;
  logic                        step_turn;
  logic                        open_valid;
  logic                        open_ready;
  logic                        close_valid;
  logic                        close_ready;
  logic          [       31:0] close_body;

  hd_t2_ahead u_ahead (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .every       (every_q),
      .table_base  (layout_q.table_base),
      .table_stride(layout_q.table_stride),
      .code_base   (layout_q.code_base),
      .code_stride (layout_q.code_stride),
      .step_valid  (step_valid),
      .step_ready  (step_ready),
      .step        (step),
      .blk_rd_en   (blk_rd_en),
      .blk_rd_addr (blk_rd_addr),
      .blk_rd_data (blk_rd_data),
      .fill_layer  (fill_layer),
      .fill_block  (fill_block),
      .fill_take   (fill_take),
      .fill_hit    (fill_hit),
      .fill_passes (fill_passes),
      .fill_bytes  (fill_bytes),
      .req_valid   (ahead_req_valid),
      .req_ready   (ahead_req_ready),
      .req_addr    (ahead_req_addr),
      .req_bytes   (ahead_req_bytes),
      .req_body    (ahead_req_body),
      .req_end     (ahead_req_end),
      .item_valid  (item_valid),
      .item_ready  (item_ready),
      .item        (item),
      .busy        (ahead_busy)
  );

  hd_t2_block u_block (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .start           (state == ST_IDLE && start),
      .every           (every_q),
      .threshold       (threshold_q),
      .item_valid      (item_valid),
      .item_ready      (item_ready),
      .item            (item),
      .contrib_valid   (step_contrib_valid),
      .contrib_ready   (contrib.ready && step_turn),
      .contrib         (step_contrib),
      .contrib_nonempty(step_nonempty),
      .contrib_packet  (step_packet),
      .blk_wr_en       (step_wr_en),
      .blk_wr_addr     (step_wr_addr),
      .blk_wr_data     (step_wr_data),
      .skip_valid      (skip_valid),
      .skip_tag        (skip_tag),
      .open_valid      (open_valid),
      .open_ready      (open_ready),
      .close_valid     (close_valid),
      .close_ready     (close_ready),
      .close_body      (close_body),
      .beat_valid      (fetch_valid && !loading),
      .beat_take       (step_take),
      .beat_data       (fetch_data),
      .beat_lo         (fetch_lo),
      .beat_count      (fetch_count),
      .busy            (step_busy)
  );

  assign step_turn = state == ST_RUN;

  // ---------------------------------------------------------------------------
  // Packet sizes and tile-parts
  // ---------------------------------------------------------------------------

  // Each packet's bin and layer are queued at its open and its body bytes at
  // its close. Both leave when the coder reports the packet's header size.
  localparam int unsigned PACKETS = 8;

  logic                     info_valid;
  logic [PART_W+4-1:0]      info;
  logic                     sizes_valid;
  logic [31:0]              sizes_body;
  logic [PART_W-1:0]        head_bin;
  logic [3:0]               head_layer;
  logic                     new_part;
  logic                     parts_collected;

  hd_fifo #(
      .WIDTH(PART_W + 4),
      .DEPTH(PACKETS)
  ) u_info (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (open_valid),
      .in_ready (open_ready),
      .in_data  ({item.step.bin, item.step.layer}),
      .out_valid(info_valid),
      .out_ready(hdr.done),
      .out_data (info),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  hd_fifo #(
      .WIDTH(32),
      .DEPTH(PACKETS)
  ) u_sizes (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (close_valid),
      .in_ready (close_ready),
      .in_data  (close_body),
      .out_valid(sizes_valid),
      .out_ready(hdr.done),
      .out_data (sizes_body),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign {head_bin, head_layer} = info;

  hd_t2_parts u_parts (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .start      (state == ST_IDLE && start),
      .add        (hdr.done),
      .bin        (head_bin),
      .layer      (head_layer),
      .bytes      (hdr.bytes + sizes_body),
      .collect    (state == ST_PARTS),
      .new_part   (new_part),
      .collected  (parts_collected),
      .parts      (parts),
      .part_bytes (part_bytes),
      .layer_bytes(layer_bytes)
  );

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------

  // Header bytes wait in a queue, so the coder goes on with the next
  // packets while a body leaves. The queue marks each packet's last header
  // beat, with an empty entry where that beat has already been queued.
  // Each packet's header leaves first, then its body from the reader up to
  // the empty read at its end.
  localparam int unsigned HEADER_BEATS = 64;

  typedef struct packed {
    logic        start;
    logic        last;
    logic [3:0]  count;
    logic [63:0] data;
  } hbeat_t;

  logic                                 hq_in_valid;
  logic                                 hq_in_ready;
  hbeat_t                               hq_in;
  logic                                 hq_valid;
  logic                                 hq_ready;
  hbeat_t                               hq;
  logic                                 last_pending;
  logic                                 mark_pending;
  logic                                 body_turn;
  logic                                 packet_first;
  logic                                 hdr_mark;

  // header beats are at most eight bytes
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AXI_DATA_W-1:0] hdr_data;
  logic [           4:0] hdr_count;
  /* verilator lint_on UNUSEDSIGNAL */
  assign hdr_data = hdr.data;
  assign hdr_count = hdr.count;

  // a close that adds no byte leaves an empty entry
  assign hdr_mark = mark_pending || (hdr.done && !hdr.valid);

  always_comb begin
    hq_in       = '0;
    hq_in_valid = 1'b0;
    hdr.ready   = 1'b0;
    if (hdr_mark) begin
      hq_in.last  = 1'b1;
      hq_in_valid = 1'b1;
    end else begin
      hq_in.start = packet_first && new_part;
      hq_in.last  = last_pending || hdr.done;
      hq_in.count = hdr_count[3:0];
      hq_in.data  = hdr_data[63:0];
      hq_in_valid = hdr.valid;
      hdr.ready   = hq_in_ready;
    end
  end

  // The queue is a two-port memory ahead of a short queue in flops, which
  // the memory refills a beat a clock.
  localparam int unsigned HPTR_W = $clog2(HEADER_BEATS);
  localparam int unsigned HCNT_W = $clog2(HEADER_BEATS + 1);

  logic [HPTR_W-1:0] hm_wr;
  logic [HPTR_W-1:0] hm_rd;
  logic [HCNT_W-1:0] hm_stored;
  logic              hm_issue;
  logic              hm_pending;
  hbeat_t            hm_data;
  logic [       2:0] hf_count;

  assign hq_in_ready = hm_stored != HCNT_W'(HEADER_BEATS);
  assign hm_issue    = (hm_stored != '0) && (32'(hf_count) + 32'(hm_pending) < 3);

  hd_ram_2p #(
      .WIDTH ($bits(hbeat_t)),
      .DEPTH (HEADER_BEATS),
      .MASKED(1'b0)
  ) u_header_store (
      .clk    (clk),
      .rd_en  (hm_issue),
      .rd_addr(hm_rd),
      .rd_data(hm_data),
      .wr_en  (hq_in_valid && hq_in_ready),
      .wr_addr(hm_wr),
      .wr_data(hq_in),
      .wr_mask('1)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      hm_wr      <= '0;
      hm_rd      <= '0;
      hm_stored  <= '0;
      hm_pending <= 1'b0;
    end else begin
      if (hq_in_valid && hq_in_ready) begin
        hm_wr <= hm_wr + 1'b1;
      end
      if (hm_issue) begin
        hm_rd <= hm_rd + 1'b1;
      end
      hm_stored  <= hm_stored + HCNT_W'(hq_in_valid && hq_in_ready) - HCNT_W'(hm_issue);
      hm_pending <= hm_issue;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo #(
      .WIDTH($bits(hbeat_t)),
      .DEPTH(4)
  ) u_header (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (hm_pending),
      .in_ready (),
      .in_data  (hm_data),
      .out_valid(hq_valid),
      .out_ready(hq_ready),
      .out_data (hq),
      .count    (hf_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    out_valid      = 1'b0;
    out_data       = '0;
    out_count      = '0;
    hq_ready       = 1'b0;
    fetch_ready    = loading || step_take;
    body_ready     = 1'b0;
    rq_ready       = 1'b0;
    if (!body_turn) begin
      out_valid = hq_valid && (hq.count != '0);
      out_data  = AXI_DATA_W'(hq.data);
      out_count = 5'(hq.count);
      hq_ready  = hq_valid && ((hq.count == '0) || out_ready);
    end else begin
      out_valid  = body_valid && body_read;
      out_data   = body_data >> (8 * body_lo);
      out_count  = body_count;
      body_ready = body_read && out_ready;
      rq_ready   = body_mark || (body_valid && body_read && out_ready && body_last);
    end
  end

  assign out_part_start = !body_turn && hq.start;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      last_pending <= 1'b0;
      mark_pending <= 1'b0;
      body_turn    <= 1'b0;
      packet_first <= 1'b1;
    end else begin
      // A close that adds no byte may come while the coder's last beat is
      // still refused, because the packer goes on while its output register
      // is empty. Its empty entry goes first, and the close beat of the next
      // packet waits behind it with its last flag kept.
      if (mark_pending) begin
        if (hq_in_ready) begin
          mark_pending <= 1'b0;
        end
      end else if (hdr.done && !hdr.valid) begin
        mark_pending <= !hq_in_ready;
      end
      if (hdr.valid && hdr.ready) begin
        last_pending <= 1'b0;
      end else if (hdr.done && hdr.valid) begin
        last_pending <= 1'b1;
      end
      if (hq_in_valid && hq_in_ready) begin
        packet_first <= hq_in.last;
      end
      if (!body_turn && hq_valid && hq_ready && hq.last) begin
        body_turn <= 1'b1;
      end
      if (body_turn && body_mark) begin
        // the body's end has left
        body_turn <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Coder operations
  // ---------------------------------------------------------------------------

  always_comb begin
    contrib.valid       = step_contrib_valid && step_turn;
    contrib.op          = step_contrib.op;
    contrib.trial       = 1'b0;
    contrib.sop         = job_q.sop;
    contrib.eph         = job_q.eph;
    contrib.nonempty    = step_nonempty;
    contrib.packet      = step_packet;
    contrib.layer       = 5'(item.step.layer);
    contrib.width       = item.step.x;
    contrib.height      = item.step.y;
    contrib.base        = item.step.block;
    contrib.x           = item.step.x;
    contrib.y           = item.step.y;
    contrib.first       = step_contrib.first;
    contrib.last        = step_contrib.last;
    contrib.included    = step_contrib.included;
    contrib.new_passes  = step_contrib.new_passes;
    contrib.zero_planes = step_contrib.zero_planes;
    contrib.lblock      = step_contrib.lblock;
    contrib.lblock_need = step_contrib.lblock_need;
    contrib.seg_count   = step_contrib.seg_count;
    contrib.seg_length  = step_contrib.seg_length;
    contrib.seg_log2    = step_contrib.seg_log2;
    if (state == ST_SETUP) begin
      contrib.op    = COP_CLEAR;
      contrib.valid = !clear_sent;
    end else if (state == ST_CLEAN) begin
      contrib.op    = COP_CLEAR;
      contrib.valid = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Reads and block state
  // ---------------------------------------------------------------------------

  always_comb begin
    fetch_req_valid = ahead_req_valid && !ahead_req_body;
    fetch_req_addr  = ahead_req_addr;
    fetch_req_bytes = ahead_req_bytes;
    if (loading) begin
      fetch_req_valid = load_issued != (BLOCK_W + 1)'(layout_q.blocks);
      fetch_req_addr  = load_addr;
      fetch_req_bytes = LEN_W'(16);
    end
  end

  always_comb begin
    blk_wr_en   = step_wr_en;
    blk_wr_addr = step_wr_addr;
    blk_wr_data = step_wr_data;
    if (loading) begin
      blk_wr_en                 = fetch_valid;
      blk_wr_addr               = BLOCK_W'(load_done);
      blk_wr_data               = '0;
      blk_wr_data.final_length  = LEN_W'(summary.length);
      blk_wr_data.s.passes      = summary.passes;
      blk_wr_data.s.zero_planes = PLANE_W'(summary.zero_planes);
      blk_wr_data.s.lblock      = 5'd3;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  logic hdr_fire;
  logic fetch_fire;
  logic set_up;
  logic drained;

  assign hdr_fire   = contrib.valid && contrib.ready;
  assign fetch_fire = fetch_req_valid && fetch_req_ready;
  assign set_up     = geom_started && geom_ready && clear_sent && hdr_idle &&
                      (load_done == (BLOCK_W + 1)'(layout_q.blocks));

  // every step has left and every byte is out
  assign drained = !pre && iter_done && !walk_busy && !ahead_busy && !step_busy && hdr_idle &&
                   !hq_valid && (hm_stored == '0) && !hm_pending && !body_turn && !mark_pending && !info_valid && !sizes_valid &&
                   !rq_valid;

  assign iter_start_pre = state == ST_SETUP && set_up;
  assign iter_start_pkt = state == ST_RUN && pre && iter_done;
  assign busy           = state != ST_IDLE;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state        <= ST_IDLE;
      load_issued  <= '0;
      load_done    <= '0;
      load_addr    <= '0;
      clear_sent   <= 1'b0;
      nodes_clean  <= 1'b0;
      geom_started <= 1'b0;
      pre          <= 1'b0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (start) begin
            job_q        <= job;
            layout_q     <= layout;
            every_q      <= every_pass;
            threshold_q  <= threshold;
            state        <= ST_SETUP;
            geom_started <= 1'b0;
            load_issued  <= '0;
            load_done    <= '0;
            load_addr    <= layout.table_base;
            clear_sent   <= nodes_clean;
            nodes_clean  <= 1'b0;
          end
        end

        // band table, summaries into block state and node clear at once
        ST_SETUP: begin
          geom_started <= 1'b1;
          if (hdr_fire) begin
            clear_sent <= 1'b1;
          end
          if (fetch_fire) begin
            load_issued <= load_issued + 1'b1;
            load_addr   <= load_addr + ADDR_W'(layout_q.table_stride);
          end
          if (fetch_valid) begin
            load_done <= load_done + 1'b1;
          end
          if (set_up) begin
            state <= ST_RUN;
            pre   <= 1'b1;
          end
        end

        // layout walks, then the packets
        ST_RUN: begin
          if (iter_start_pkt) begin
            pre <= 1'b0;
          end
          if (drained) begin
            state <= ST_PARTS;
          end
        end

        ST_PARTS: begin
          if (parts_collected) begin
            state <= ST_CLEAN;
          end
        end

        // The nodes are cleared for the next tile while this stage waits
        // for it, so the clear is not paid at the next tile start.
        ST_CLEAN: begin
          if (hdr_fire) begin
            nodes_clean <= 1'b1;
            state       <= ST_IDLE;
          end
        end

        default: state <= ST_IDLE;
      endcase
    end
  end



endmodule
