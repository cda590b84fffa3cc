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

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_GEOM,
    ST_LOAD,
    ST_PRE_WAIT,
    ST_PKT_WAIT,
    ST_PKT_SETUP,
    ST_OPEN,
    ST_FLUSH,
    ST_FLUSH_WAIT,
    ST_PKT_DONE,
    ST_PARTS,
    ST_CLEAN,
    ST_WALK_START,
    ST_WALK,
    ST_DRAIN
  } state_e;

  typedef enum logic [1:0] {
    MODE_ZBP,
    MODE_INCL,
    MODE_HDR,
    MODE_BODY
  } mode_e;

  state_e                                      state;
  mode_e                                       mode;
  hd_job_t                                     job_q;
  // the coefficient region of the slot is not read by this stage
  /* verilator lint_off UNUSEDSIGNAL */
  hd_slot_layout_t                             layout_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [LAYERS_MAX-1:0]            every_q;
  logic            [LAYERS_MAX-1:0][SLOPE_W:0] threshold_q;

  // ---------------------------------------------------------------------------
  // Packet order and precinct walk
  // ---------------------------------------------------------------------------

  hd_t2_walk_if walk ();

  logic                      geom_ready;
  logic                      geom_started;
  logic                      iter_start_pre;
  logic                      iter_start_pkt;
  logic                      iter_advance;
  logic                      iter_ready;
  logic                      iter_done;
  logic         [       4:0] it_layer;
  logic         [PART_W-1:0] bin;
  logic                      walk_start;
  logic                      walk_done;
  hd_coder_op_e              walk_op;

  always_comb begin
    case (mode)
      MODE_ZBP:  walk_op = COP_LAYOUT;
      MODE_INCL: walk_op = COP_MARK;
      default:   walk_op = COP_CODE;
    endcase
  end

  hd_t2_order #(
      .DRY(1'b0)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .job       (job_q),
      .geom_start(state == ST_GEOM && !geom_started),
      .geom_ready(geom_ready),
      .start_pre (iter_start_pre),
      .start_pkt (iter_start_pkt),
      .advance   (iter_advance),
      .ready     (iter_ready),
      .done      (iter_done),
      .layer     (it_layer),
      .bin       (bin),
      .walk_start(walk_start),
      .with_band (mode != MODE_BODY),
      .block_op  (walk_op),
      .walk      (walk),
      .walk_done (walk_done)
  );

  assign walk_start = state == ST_WALK_START;

  // ---------------------------------------------------------------------------
  // Header coder, block state and reader
  // ---------------------------------------------------------------------------

  hd_t2_contrib_if contrib ();
  hd_t2_hdr_if hdr ();

  logic        hdr_idle;
  logic [31:0] hdr_bytes;
  logic        hdr_done_seen;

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

  logic                        blk_rd_en;
  logic          [BLOCK_W-1:0] blk_rd_addr;
  hd_blk_state_t               blk_rd_data;
  logic                        blk_wr_en;
  logic          [BLOCK_W-1:0] blk_wr_addr;
  hd_blk_state_t               blk_wr_data;

  hd_ram_2p #(
      .WIDTH($bits(hd_blk_state_t)),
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

  logic                  fetch_req_valid;
  logic                  fetch_req_ready;
  logic [    ADDR_W-1:0] fetch_req_addr;
  logic [     LEN_W-1:0] fetch_req_bytes;
  logic                  fetch_valid;
  logic                  fetch_ready;
  logic [AXI_DATA_W-1:0] fetch_data;
  logic [           3:0] fetch_lo;
  logic [           4:0] fetch_count;
  logic                  fetch_last;

  hd_t2_fetch u_fetch (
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
      .axi      (axi)
  );

  // ---------------------------------------------------------------------------
  // Tile state
  // ---------------------------------------------------------------------------

  logic            [ BLOCK_W:0] load_issued;
  logic            [ BLOCK_W:0] load_done;
  logic            [ADDR_W-1:0] load_addr;
  logic                         clear_sent;
  logic                         nodes_clean;
  // only the pass count and zero bit-planes of a summary are needed here
  /* verilator lint_off UNUSEDSIGNAL */
  hd_blk_summary_t              summary;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         any_new;
  logic            [      31:0] body_bytes;
  logic            [      15:0] packet_index;
  logic                         part_pending;
  logic            [      31:0] packet_bytes;

  assign summary = hd_blk_summary_t'(fetch_data);

  // checked against the pass-table size by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic summary_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign summary_valid = (state == ST_LOAD) && fetch_valid;
  assign fill_layer = it_layer[3:0];
  assign packet_bytes = hdr_bytes + body_bytes + (job_q.sop ? 32'd6 : 32'd0) +
                        (job_q.eph ? 32'd2 : 32'd0);

  // ---------------------------------------------------------------------------
  // Tile-parts
  // ---------------------------------------------------------------------------

  logic new_part;
  logic parts_collected;

  hd_t2_parts u_parts (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .start      (state == ST_IDLE && start),
      .add        (state == ST_PKT_DONE),
      .bin        (bin),
      .layer      (it_layer[3:0]),
      .bytes      (packet_bytes),
      .collect    (state == ST_PARTS),
      .new_part   (new_part),
      .collected  (parts_collected),
      .parts      (parts),
      .part_bytes (part_bytes),
      .layer_bytes(layer_bytes)
  );

  // ---------------------------------------------------------------------------
  // Read-ahead and block steps
  // ---------------------------------------------------------------------------

  logic                        ahead_req_valid;
  logic          [ ADDR_W-1:0] ahead_req_addr;
  logic          [  LEN_W-1:0] ahead_req_bytes;
  logic                        ahead_busy;
  logic                        item_valid;
  logic                        item_ready;
  hd_t2_item_t                 item;
  logic                        step_valid;
  hd_contrib_t                 step;
  logic                        step_wr_en;
  logic          [BLOCK_W-1:0] step_wr_addr;
  hd_blk_state_t               step_wr_data;
  logic                        step_new;
  logic                        step_body_valid;
  logic          [  LEN_W-1:0] step_body;
  logic                        step_take;
  logic                        step_busy;
  logic                        pipe_idle;
  logic                        step_turn;
  logic                        body_turn;
  logic                        out_fire;
  logic          [        3:0] body_pending;

  hd_t2_ahead u_ahead (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .mode        (2'(mode)),
      .every       (every_q[it_layer[3:0]]),
      .table_base  (layout_q.table_base),
      .table_stride(layout_q.table_stride),
      .code_base   (layout_q.code_base),
      .code_stride (layout_q.code_stride),
      .walk        (walk),
      .blk_rd_en   (blk_rd_en),
      .blk_rd_addr (blk_rd_addr),
      .blk_rd_data (blk_rd_data),
      .fill_block  (fill_block),
      .fill_take   (fill_take),
      .fill_hit    (fill_hit),
      .fill_passes (fill_passes),
      .fill_bytes  (fill_bytes),
      .req_valid   (ahead_req_valid),
      .req_ready   (fetch_req_ready && state != ST_LOAD),
      .req_addr    (ahead_req_addr),
      .req_bytes   (ahead_req_bytes),
      .item_valid  (item_valid),
      .item_ready  (item_ready),
      .item        (item),
      .busy        (ahead_busy)
  );

  hd_t2_block u_block (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .mode         (2'(mode)),
      .every        (every_q[it_layer[3:0]]),
      .threshold    (threshold_q[it_layer[3:0]]),
      .item_valid   (item_valid),
      .item_ready   (item_ready),
      .item         (item),
      .contrib_valid(step_valid),
      .contrib_ready(contrib.ready && step_turn),
      .contrib      (step),
      .blk_wr_en    (step_wr_en),
      .blk_wr_addr  (step_wr_addr),
      .blk_wr_data  (step_wr_data),
      .mark_new     (step_new),
      .body_valid   (step_body_valid),
      .body_add     (step_body),
      .beat_valid   (fetch_valid && !body_turn && state != ST_LOAD),
      .beat_take    (step_take),
      .beat_data    (fetch_data),
      .beat_lo      (fetch_lo),
      .beat_count   (fetch_count),
      .busy         (step_busy)
  );

  assign pipe_idle = !ahead_busy && !step_busy;
  assign step_turn = !(state inside {ST_LOAD, ST_OPEN, ST_FLUSH, ST_CLEAN});

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------

  // SOP, header and EPH come from the coder, the body from the reader. A
  // body leaves while the next packet is marked, so the reader's beats
  // belong to the output for as long as body reads are pending.
  assign hdr.ready = out_ready && !body_turn;
  assign body_turn = body_pending != '0;
  assign out_fire  = out_valid && out_ready;

  always_comb begin
    if (body_turn) begin
      out_valid = fetch_valid;
      out_data  = fetch_data >> (8 * fetch_lo);
      out_count = fetch_count;
    end else begin
      out_valid = hdr.valid;
      out_data  = hdr.data;
      out_count = hdr.count;
    end
  end

  assign out_part_start = part_pending && !body_turn;

  // ---------------------------------------------------------------------------
  // Coder operations
  // ---------------------------------------------------------------------------

  always_comb begin
    contrib.valid       = 1'b0;
    contrib.op          = step.op;
    contrib.trial       = 1'b0;
    contrib.sop         = job_q.sop;
    contrib.eph         = job_q.eph;
    contrib.nonempty    = any_new;
    contrib.packet      = packet_index;
    contrib.layer       = it_layer;
    contrib.width       = item.x;
    contrib.height      = item.y;
    contrib.base        = item.block;
    contrib.x           = item.x;
    contrib.y           = item.y;
    contrib.first       = step.first;
    contrib.last        = step.last;
    contrib.included    = step.included;
    contrib.new_passes  = step.new_passes;
    contrib.zero_planes = step.zero_planes;
    contrib.lblock      = step.lblock;
    contrib.lblock_need = step.lblock_need;
    contrib.seg_count   = step.seg_count;
    contrib.seg_length  = step.seg_length;
    contrib.seg_log2    = step.seg_log2;
    case (state)
      ST_LOAD: begin
        contrib.op    = COP_CLEAR;
        contrib.valid = !clear_sent;
      end
      ST_CLEAN: begin
        contrib.op    = COP_CLEAR;
        contrib.valid = 1'b1;
      end
      ST_OPEN: begin
        contrib.op    = COP_OPEN;
        contrib.valid = 1'b1;
      end
      ST_FLUSH: begin
        contrib.op    = COP_CLOSE;
        contrib.valid = 1'b1;
      end
      default: contrib.valid = step_valid;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Reads and block state
  // ---------------------------------------------------------------------------

  always_comb begin
    fetch_req_valid = ahead_req_valid;
    fetch_req_addr  = ahead_req_addr;
    fetch_req_bytes = ahead_req_bytes;
    if (state == ST_LOAD) begin
      fetch_req_valid = load_issued != (BLOCK_W + 1)'(layout_q.blocks);
      fetch_req_addr  = load_addr;
      fetch_req_bytes = LEN_W'(16);
    end
  end

  assign fetch_ready = (state == ST_LOAD) || (!body_turn && step_take) || (body_turn && out_ready);

  always_comb begin
    blk_wr_en   = step_wr_en;
    blk_wr_addr = step_wr_addr;
    blk_wr_data = step_wr_data;
    if (state == ST_LOAD) begin
      blk_wr_en = fetch_valid;
      blk_wr_addr = BLOCK_W'(load_done);
      blk_wr_data = '0;
      blk_wr_data.passes = summary.passes;
      blk_wr_data.zero_planes = PLANE_W'(summary.zero_planes);
      blk_wr_data.lblock = 5'd3;
    end
  end

  assign iter_start_pre = (state == ST_LOAD) && clear_sent && hdr_idle &&
                          (load_done == (BLOCK_W + 1)'(layout_q.blocks));
  assign iter_start_pkt = (state == ST_PRE_WAIT) && iter_done;
  assign iter_advance   = (state == ST_PKT_DONE) ||
                          ((state == ST_WALK) && walk_done && (mode == MODE_ZBP));

  assign busy = state != ST_IDLE;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  logic hdr_fire;
  logic fetch_fire;

  assign hdr_fire   = contrib.valid && contrib.ready;
  assign fetch_fire = fetch_req_valid && fetch_req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state         <= ST_IDLE;
      mode          <= MODE_ZBP;
      load_issued   <= '0;
      load_done     <= '0;
      load_addr     <= '0;
      clear_sent    <= 1'b0;
      nodes_clean   <= 1'b0;
      geom_started  <= 1'b0;
      any_new       <= 1'b0;
      body_bytes    <= '0;
      packet_index  <= '0;
      part_pending  <= 1'b0;
      hdr_bytes     <= '0;
      hdr_done_seen <= 1'b0;
      body_pending  <= '0;
    end else begin
      if (out_fire && !body_turn) begin
        part_pending <= 1'b0;
      end
      body_pending <= body_pending + 4'(fetch_fire && mode == MODE_BODY) -
                      4'(body_turn && fetch_valid && out_ready && fetch_last);
      if (step_new) begin
        any_new <= 1'b1;
      end
      if (step_body_valid) begin
        body_bytes <= body_bytes + 32'(step_body);
      end

      case (state)
        ST_IDLE: begin
          if (start) begin
            job_q        <= job;
            layout_q     <= layout;
            every_q      <= every_pass;
            threshold_q  <= threshold;
            state        <= ST_GEOM;
            mode         <= MODE_ZBP;
            geom_started <= 1'b0;
            load_issued  <= '0;
            load_done    <= '0;
            load_addr    <= layout.table_base;
            clear_sent   <= nodes_clean;
            nodes_clean  <= 1'b0;
            packet_index <= '0;
          end
        end

        ST_GEOM: begin
          geom_started <= 1'b1;
          if (geom_started && geom_ready) begin
            state <= ST_LOAD;
          end
        end

        // summaries into block state while the node memory clears
        ST_LOAD: begin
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
          if (clear_sent && hdr_idle && (load_done == (BLOCK_W + 1)'(layout_q.blocks))) begin
            state <= ST_PRE_WAIT;
            mode  <= MODE_ZBP;
          end
        end

        // ---------------------------------------------------------------------
        // Node layout and zero bit-plane trees
        // ---------------------------------------------------------------------

        ST_PRE_WAIT: begin
          if (iter_done) begin
            state <= ST_PKT_WAIT;
          end else if (iter_ready) begin
            state <= ST_WALK_START;
          end
        end

        // ---------------------------------------------------------------------
        // Packets
        // ---------------------------------------------------------------------

        ST_PKT_WAIT: begin
          if (iter_done) begin
            if (!body_turn) begin
              state <= ST_PARTS;
            end
          end else if (iter_ready) begin
            state <= ST_PKT_SETUP;
          end
        end

        ST_PKT_SETUP: begin
          if (pipe_idle) begin
            any_new       <= 1'b0;
            body_bytes    <= '0;
            hdr_done_seen <= 1'b0;
            mode          <= MODE_INCL;
            part_pending  <= new_part;
            state         <= ST_WALK_START;
          end
        end

        ST_OPEN: begin
          if (hdr_fire) begin
            mode  <= MODE_HDR;
            state <= any_new ? ST_WALK_START : ST_FLUSH;
          end
        end

        ST_FLUSH: begin
          if (hdr_fire) begin
            state <= ST_FLUSH_WAIT;
          end
        end

        // the body follows once the last header byte has left the coder
        ST_FLUSH_WAIT: begin
          if (hdr.done) begin
            hdr_done_seen <= 1'b1;
            hdr_bytes     <= hdr.bytes - (job_q.sop ? 32'd6 : 32'd0) - (job_q.eph ? 32'd2 : 32'd0);
          end
          if ((hdr_done_seen || hdr.done) && hdr_idle) begin
            if (any_new) begin
              mode  <= MODE_BODY;
              state <= ST_WALK_START;
            end else begin
              state <= ST_PKT_DONE;
            end
          end
        end

        ST_PKT_DONE: begin
          mode <= MODE_INCL;
          packet_index <= packet_index + 1'b1;
          state <= ST_PKT_WAIT;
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

        // ---------------------------------------------------------------------
        // Walk over the bands and blocks of one precinct
        // ---------------------------------------------------------------------

        ST_WALK_START: begin
          state <= ST_WALK;
        end

        ST_WALK: begin
          if (walk_done) begin
            state <= (mode == MODE_ZBP) ? ST_PRE_WAIT : ST_DRAIN;
          end
        end

        // every step of the walk has reached the coder and block state
        ST_DRAIN: begin
          if (pipe_idle) begin
            case (mode)
              MODE_INCL: state <= ST_OPEN;
              MODE_HDR:  state <= ST_FLUSH;
              default:   state <= ST_PKT_DONE;
            endcase
          end
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

endmodule
