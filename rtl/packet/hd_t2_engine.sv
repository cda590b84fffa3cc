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
  logic          [TILE_W-1:0] it_px;
  logic          [TILE_W-1:0] it_py;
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
      .DRY        (1'b0),
      .TRIAL      (1'b0),
      .PAYLOAD_RAM(1'b1)
  ) u_hdr (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(flush),
      .in   (contrib),
      .out  (hdr)
  );

  assign hdr_idle = hdr.idle;

  logic                        blk_rd_en;
  logic         [ BLOCK_W-1:0] blk_rd_addr;
  hd_t2_state_t                blk_rd_data;
  hd_t2_stored_t               blk_stored;
  logic                        blk_wr_en;
  logic         [ BLOCK_W-1:0] blk_wr_addr;
  hd_t2_state_t                blk_wr_data;
  logic                        blk_crowded;

  // Steps of consecutive blocks meet different parity banks. Where the
  // block step writes the bank that a step reads, the write waits a clock.
  hd_ram_banked #(
      .WIDTH($bits(hd_t2_stored_t)),
      .DEPTH(BLOCKS_MAX),
      .QUEUE(2)
  ) u_blocks (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (blk_rd_en),
      .rd_addr(blk_rd_addr),
      .rd_data(blk_stored),
      .wr_en  (blk_wr_en),
      .wr_addr(blk_wr_addr),
      .wr_data(state_narrow(blk_wr_data)),
      .crowded(blk_crowded)
  );

  assign blk_rd_data = state_widen(blk_stored);

  logic                  ahead_req_valid;
  logic                  ahead_req_ready;
  logic [    ADDR_W-1:0] ahead_req_addr;
  logic [     LEN_W-1:0] ahead_req_bytes;
  logic                  ahead_req_body;
  logic                  ahead_req_end;
  logic                  fetch_req_valid;
  logic                  fetch_req_ready;
  logic [    ADDR_W-1:0] fetch_req_addr;
  logic [     LEN_W-1:0] fetch_req_bytes;
  logic                  fetch_valid;
  logic                  fetch_ready;
  logic [AXI_DATA_W-1:0] fetch_data;
  logic [           3:0] fetch_lo;
  logic [           4:0] fetch_count;
  logic                  body_valid;
  logic                  body_ready;
  logic [AXI_DATA_W-1:0] body_data;
  logic [           3:0] body_lo;
  logic [           4:0] body_count;
  logic                  body_last;
  logic                  order_valid;
  logic                  order_ready;
  logic                  order_end;

  hd_t2_reads u_reads (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .loading        (loading),
      .entry_req_valid(fetch_req_valid),
      .entry_req_ready(fetch_req_ready),
      .entry_req_addr (fetch_req_addr),
      .entry_req_bytes(fetch_req_bytes),
      .ahead_req_valid(ahead_req_valid),
      .ahead_req_ready(ahead_req_ready),
      .ahead_req_addr (ahead_req_addr),
      .ahead_req_bytes(ahead_req_bytes),
      .ahead_req_body (ahead_req_body),
      .ahead_req_end  (ahead_req_end),
      .entry_valid    (fetch_valid),
      .entry_ready    (fetch_ready),
      .entry_data     (fetch_data),
      .entry_lo       (fetch_lo),
      .entry_count    (fetch_count),
      .body_valid     (body_valid),
      .body_ready     (body_ready),
      .body_data      (body_data),
      .body_lo        (body_lo),
      .body_count     (body_count),
      .body_last      (body_last),
      .order_valid    (order_valid),
      .order_ready    (order_ready),
      .order_end      (order_end),
      .axi            (axi)
  );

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
      .every       (every_pass),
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
      .blk_crowded (blk_crowded),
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
      .every           (every_pass),
      .threshold       (threshold),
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

  logic output_empty;

  hd_t2_output u_output (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .hdr           (hdr),
      .new_part      (new_part),
      .body_valid    (body_valid),
      .body_ready    (body_ready),
      .body_data     (body_data),
      .body_lo       (body_lo),
      .body_count    (body_count),
      .body_last     (body_last),
      .order_valid   (order_valid),
      .order_ready   (order_ready),
      .order_end     (order_end),
      .out_valid     (out_valid),
      .out_ready     (out_ready),
      .out_data      (out_data),
      .out_count     (out_count),
      .out_part_start(out_part_start),
      .empty         (output_empty)
  );

  assign fetch_ready = loading || step_take;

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
                   output_empty && !info_valid && !sizes_valid && !order_valid;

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
