// =============================================================================
// hd_t2_engine.sv
// Packet sequencer shared by the dry and real runs
// =============================================================================

module hd_t2_engine
  import hd_pkg::*;
  import hd_t2_pkg::*;
#(
    parameter bit DRY = 1'b0
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           flush,
    input  logic                                           start,
    input  logic                                           rerun,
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

  typedef enum logic [5:0] {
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
    ST_WALK_START,
    ST_WALK,
    ST_READ,
    ST_LOAD_BLOCK,
    ST_ACT,
    ST_BODY_DRAIN,
    ST_NEXT_BLOCK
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
  logic                      walk_block;
  hd_coder_op_e              walk_op;
  logic         [CELL_W-1:0] block_x;
  logic         [CELL_W-1:0] block_y;

  always_comb begin
    case (mode)
      MODE_ZBP:  walk_op = COP_LAYOUT;
      MODE_INCL: walk_op = COP_MARK;
      default:   walk_op = COP_CODE;
    endcase
  end

  hd_t2_order #(
      .DRY(DRY)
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

  // bands go straight to the coder, blocks wait for the block step
  assign walk_start = state == ST_WALK_START;
  assign walk_block = (state == ST_WALK) && walk.valid && (walk.op != COP_BAND);
  assign walk.ready = (state == ST_WALK) && ((walk.op != COP_BAND) || contrib.ready);

  // ---------------------------------------------------------------------------
  // Header coder, block state and reader
  // ---------------------------------------------------------------------------

  hd_t2_contrib_if contrib ();
  hd_t2_hdr_if hdr ();

  logic        hdr_idle;
  logic [31:0] hdr_bytes;
  logic        hdr_done_seen;

  hd_t2_coder #(
      .DRY  (DRY),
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
  hd_blk_state_t               blk_rd_data;
  logic                        blk_wr_en;
  logic          [BLOCK_W-1:0] blk_wr_addr;
  hd_blk_state_t               blk_wr_data;
  logic          [BLOCK_W-1:0] block_k;

  hd_ram_2p #(
      .WIDTH($bits(hd_blk_state_t)),
      .DEPTH(BLOCKS_MAX)
  ) u_blocks (
      .clk    (clk),
      .rd_en  (blk_rd_en),
      .rd_addr(block_k),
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
  // Walk state
  // ---------------------------------------------------------------------------

  logic            [ BLOCK_W:0] load_issued;
  logic            [ BLOCK_W:0] load_done;
  logic            [ADDR_W-1:0] load_addr;
  logic                         clear_sent;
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
  assign fill_layer = it_layer[3:0];
  assign fill_block = block_k;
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
  // Block step
  // ---------------------------------------------------------------------------

  logic                       unit_done;
  hd_blk_state_t              blk;
  logic          [ LEN_W-1:0] unit_body;
  logic                       unit_contrib_valid;
  hd_contrib_t                unit_contrib;
  logic                       unit_req_valid;
  logic          [ADDR_W-1:0] unit_req_addr;
  logic          [ LEN_W-1:0] unit_req_bytes;
  logic                       unit_take;
  logic          [ADDR_W-1:0] table_addr;
  logic          [ADDR_W-1:0] code_addr;

  hd_t2_block #(
      .DRY(DRY)
  ) u_block (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .start        (state == ST_LOAD_BLOCK),
      .mode         (2'(mode)),
      .every        (every_q[it_layer[3:0]]),
      .threshold    (threshold_q[it_layer[3:0]]),
      .fill_hit     (fill_hit),
      .fill_passes  (fill_passes),
      .fill_bytes   (fill_bytes),
      .fill_take    (fill_take),
      .blk_in       (blk_rd_data),
      .table_addr   (table_addr),
      .code_addr    (code_addr),
      .done         (unit_done),
      .blk          (blk),
      .body_add     (unit_body),
      .contrib_valid(unit_contrib_valid),
      .contrib_ready(contrib.ready && state == ST_ACT),
      .contrib      (unit_contrib),
      .req_valid    (unit_req_valid),
      .req_ready    (fetch_req_ready && state == ST_ACT),
      .req_addr     (unit_req_addr),
      .req_bytes    (unit_req_bytes),
      .beat_valid   (fetch_valid && state == ST_ACT),
      .beat_take    (unit_take),
      .beat_data    (fetch_data),
      .beat_lo      (fetch_lo),
      .beat_count   (fetch_count)
  );

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------

  logic out_fire;
  logic body_turn;
  logic [3:0] body_pending;

  // SOP, header and EPH come from the coder, the body from the reader
  assign hdr.ready = DRY || (out_ready && !body_turn);
  assign body_turn = mode == MODE_BODY;
  assign out_fire  = out_valid && out_ready;

  always_comb begin
    out_valid = 1'b0;
    out_data  = '0;
    out_count = '0;
    if (!DRY) begin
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
  end

  assign out_part_start = part_pending;

  // ---------------------------------------------------------------------------
  // Coder operations
  // ---------------------------------------------------------------------------

  always_comb begin
    contrib.valid       = 1'b0;
    contrib.op          = COP_CLEAR;
    contrib.trial       = 1'b0;
    contrib.sop         = job_q.sop;
    contrib.eph         = job_q.eph;
    contrib.nonempty    = any_new;
    contrib.packet      = packet_index;
    contrib.layer       = it_layer;
    contrib.width       = walk.width;
    contrib.height      = walk.height;
    contrib.base        = walk.base;
    contrib.x           = block_x;
    contrib.y           = block_y;
    contrib.first       = unit_contrib.first;
    contrib.last        = unit_contrib.last;
    contrib.included    = unit_contrib.included;
    contrib.new_passes  = unit_contrib.new_passes;
    contrib.zero_planes = unit_contrib.zero_planes;
    contrib.lblock      = unit_contrib.lblock;
    contrib.lblock_need = unit_contrib.lblock_need;
    contrib.seg_count   = unit_contrib.seg_count;
    contrib.seg_length  = unit_contrib.seg_length;
    contrib.seg_log2    = unit_contrib.seg_log2;
    case (state)
      ST_LOAD: contrib.valid = !clear_sent;
      ST_WALK: begin
        contrib.op    = COP_BAND;
        contrib.valid = walk.valid && (walk.op == COP_BAND);
      end
      ST_OPEN: begin
        contrib.op    = COP_OPEN;
        contrib.valid = 1'b1;
      end
      ST_FLUSH: begin
        contrib.op    = COP_CLOSE;
        contrib.valid = 1'b1;
      end
      ST_ACT: begin
        contrib.op    = unit_contrib.op;
        contrib.valid = unit_contrib_valid;
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------

  always_comb begin
    fetch_req_valid = 1'b0;
    fetch_req_addr  = load_addr;
    fetch_req_bytes = LEN_W'(16);
    if (state == ST_LOAD) begin
      fetch_req_valid = load_issued != (BLOCK_W + 1)'(layout_q.blocks);
    end else if (state == ST_ACT) begin
      fetch_req_valid = unit_req_valid;
      fetch_req_addr  = unit_req_addr;
      fetch_req_bytes = unit_req_bytes;
    end
  end

  assign fetch_ready = (state == ST_LOAD) ||
                       ((state == ST_ACT) && unit_take) ||
                       (body_turn && out_ready);

  // block state
  assign blk_rd_en = state == ST_READ;

  always_comb begin
    blk_wr_en   = 1'b0;
    blk_wr_addr = block_k;
    blk_wr_data = blk;
    if (state == ST_LOAD) begin
      blk_wr_en = fetch_valid;
      blk_wr_addr = BLOCK_W'(load_done);
      blk_wr_data = '0;
      blk_wr_data.passes = summary.passes;
      blk_wr_data.zero_planes = PLANE_W'(summary.zero_planes);
      blk_wr_data.lblock = 5'd3;
    end else if (state == ST_NEXT_BLOCK) begin
      blk_wr_en = mode != MODE_ZBP;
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
      block_k       <= '0;
      block_x       <= '0;
      block_y       <= '0;
      load_issued   <= '0;
      load_done     <= '0;
      load_addr     <= '0;
      clear_sent    <= 1'b0;
      geom_started  <= 1'b0;
      any_new       <= 1'b0;
      body_bytes    <= '0;
      packet_index  <= '0;
      part_pending  <= 1'b0;
      hdr_bytes     <= '0;
      hdr_done_seen <= 1'b0;
      body_pending  <= '0;
    end else begin
      if (out_fire) begin
        part_pending <= 1'b0;
      end
      body_pending <= body_pending + 4'(fetch_fire && body_turn) -
                      4'(body_turn && fetch_valid && out_ready && fetch_last);

      case (state)
        ST_IDLE: begin
          if (start) begin
            // a rerun keeps the job of the previous run
            if (!rerun) begin
              job_q    <= job;
              layout_q <= layout;
            end
            every_q      <= every_pass;
            threshold_q  <= threshold;
            state        <= ST_GEOM;
            mode         <= MODE_ZBP;
            geom_started <= 1'b0;
            load_issued  <= '0;
            load_done    <= '0;
            load_addr    <= rerun ? layout_q.table_base : layout.table_base;
            clear_sent   <= 1'b0;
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
            state <= ST_PARTS;
          end else if (iter_ready) begin
            state <= ST_PKT_SETUP;
          end
        end

        ST_PKT_SETUP: begin
          any_new       <= 1'b0;
          body_bytes    <= '0;
          hdr_done_seen <= 1'b0;
          mode          <= MODE_INCL;
          part_pending  <= !DRY && new_part;
          state         <= ST_WALK_START;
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
            if (any_new && !DRY) begin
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
            state <= ST_IDLE;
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
            case (mode)
              MODE_ZBP:  state <= ST_PRE_WAIT;
              MODE_INCL: state <= ST_OPEN;
              MODE_HDR:  state <= ST_FLUSH;
              default:   state <= ST_BODY_DRAIN;
            endcase
          end else if (walk_block) begin
            block_k <= walk.block;
            block_x <= walk.x;
            block_y <= walk.y;
            state   <= ST_READ;
          end
        end

        // slot addresses of the block, one multiply a port
        ST_READ: begin
          table_addr <= layout_q.table_base + ADDR_W'(block_k) * ADDR_W'(layout_q.table_stride);
          code_addr  <= layout_q.code_base + ADDR_W'(block_k) * ADDR_W'(layout_q.code_stride);
          state      <= ST_LOAD_BLOCK;
        end

        ST_LOAD_BLOCK: begin
          state <= ST_ACT;
        end

        ST_ACT: begin
          if (unit_done) begin
            if (mode == MODE_INCL && blk.new_passes > blk.done_passes) begin
              any_new <= 1'b1;
            end
            body_bytes <= body_bytes + 32'(unit_body);
            state      <= ST_NEXT_BLOCK;
          end
        end

        ST_BODY_DRAIN: begin
          if (body_pending == '0) begin
            state <= ST_PKT_DONE;
          end
        end

        ST_NEXT_BLOCK: begin
          state <= ST_WALK;
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

endmodule
