// =============================================================================
// hd_t2_block.sv
// Block steps of a walk: truncation, contribution, state
// =============================================================================

module hd_t2_block
  import hd_pkg::*;
  import hd_t2_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           flush,
    input  logic          [           1:0] mode,
    input  logic                           every,
    input  logic          [     SLOPE_W:0] threshold,
    input  logic                           item_valid,
    output logic                           item_ready,
    // the engine takes the position fields to the coder itself
    /* verilator lint_off UNUSEDSIGNAL */
    input  hd_t2_item_t                    item,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           contrib_valid,
    input  logic                           contrib_ready,
    output hd_contrib_t                    contrib,
    output logic                           blk_wr_en,
    output logic          [   BLOCK_W-1:0] blk_wr_addr,
    output hd_blk_state_t                  blk_wr_data,
    output logic                           mark_new,
    output logic                           body_valid,
    output logic          [     LEN_W-1:0] body_add,
    input  logic                           beat_valid,
    output logic                           beat_take,
    input  logic          [AXI_DATA_W-1:0] beat_data,
    // pass entries are 8-byte aligned, so only bit 3 of the offset matters
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [           3:0] beat_lo,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [           4:0] beat_count,
    output logic                           busy
);

  localparam logic [1:0] MODE_ZBP = 2'd0;
  localparam logic [1:0] MODE_INCL = 2'd1;
  localparam logic [1:0] MODE_HDR = 2'd2;
  localparam logic [1:0] MODE_BODY = 2'd3;

  typedef enum logic [2:0] {
    ST_HEAD,
    ST_TRUNC,
    ST_MARK,
    ST_SEG_FETCH,
    ST_SEG_EMIT
  } state_e;

  state_e                     state;
  hd_blk_state_t              blk;
  hd_blk_state_t              head;
  logic                       included;
  logic                       head_now;
  logic                       contrib_fire;
  logic          [PASS_W-1:0] head_passes;

  assign head         = item.blk;
  assign included     = blk.done_passes != '0;
  assign head_now     = head.new_passes > head.done_passes;
  assign contrib_fire = contrib_valid && contrib_ready;
  assign busy         = item_valid || (state != ST_HEAD);

  // a step without pass entries takes the record or every_pass point
  assign head_passes  = head.filled ? head.new_passes : every ? head.passes : head.done_passes;

  // ---------------------------------------------------------------------------
  // Pass entries and codeword segments
  // ---------------------------------------------------------------------------

  logic           [PASS_W-1:0] scan_pass;
  logic           [PASS_W-1:0] scan_end;
  logic           [PASS_W-1:0] trunc_best;
  logic           [PASS_W-1:0] seg_count;
  logic           [PASS_W-1:0] seg_total;
  logic           [PASS_W-1:0] seg_emit;
  logic           [ LEN_W-1:0] seg_start;
  logic           [       4:0] seg_lblock;
  logic           [ LEN_W-1:0] seg_first_length;
  logic           [       2:0] seg_first_log2;
  logic                        seg_read_pending;
  logic                        entry_half;
  // the reserved bits of a pass entry are not read
  /* verilator lint_off UNUSEDSIGNAL */
  hd_pass_entry_t              entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        entry_second;
  logic                        entry_closes;
  logic                        entry_final;
  logic                        entry_above;
  logic           [ LEN_W-1:0] entry_end;
  logic           [ LEN_W-1:0] entry_len;
  logic           [PASS_W-1:0] entry_passes;
  logic           [       2:0] entry_log2;
  logic           [       5:0] entry_bits;
  logic           [       5:0] entry_need;

  assign entry = hd_pass_entry_t'(beat_data[64*(int'(beat_lo[3])+int'(entry_half))+:64]);
  assign entry_second = !beat_lo[3] && (beat_count == 5'd16);
  assign entry_final = scan_pass + 1'b1 == scan_end;
  assign entry_closes = entry.term || entry_final;
  assign entry_above = entry.hull && ({1'b0, entry.slope} >= threshold);
  // a cut pass ends at the record's byte count
  assign entry_end = (blk.filled && entry_final) ? blk.new_length : entry.length;
  assign entry_len = entry_end - seg_start;
  assign entry_passes = seg_count + 1'b1;
  assign entry_log2 = floor_log2(entry_passes);
  assign entry_bits = 6'(bit_length(entry_len));
  assign entry_need = (entry_bits > 6'(entry_log2)) ? entry_bits - 6'(entry_log2) : 6'd0;
  assign beat_take = (state inside {ST_TRUNC, ST_SEG_FETCH}) &&
                     (entry_half || !entry_second || entry_final);

  // entry bits: 23:0 segment length, 26:24 log2 of its pass count
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] seg_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */

  hd_ram_2p #(
      .WIDTH(32),
      .DEPTH(1 << PASS_W)
  ) u_segments (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(seg_emit),
      .rd_data(seg_rd_data),
      .wr_en  ((state == ST_SEG_FETCH) && beat_valid && entry_closes),
      .wr_addr(seg_total),
      .wr_data(32'({entry_log2, entry_len})),
      .wr_mask('1)
  );

  // ---------------------------------------------------------------------------
  // Contributions
  // ---------------------------------------------------------------------------

  logic head_emit;

  // steps that leave in the clock they arrive
  always_comb begin
    head_emit = 1'b0;
    if (item_valid && state == ST_HEAD) begin
      if (item.band || mode == MODE_ZBP) begin
        head_emit = 1'b1;
      end else if (mode == MODE_INCL) begin
        head_emit = !item.read;
      end else if (mode == MODE_HDR) begin
        head_emit = !head_now;
      end
    end
  end

  always_comb begin
    contrib             = '0;
    contrib.op          = COP_CODE;
    contrib.first       = 1'b1;
    contrib.last        = 1'b1;
    contrib.included    = included;
    contrib.new_passes  = blk.new_passes - blk.done_passes;
    contrib.zero_planes = blk.zero_planes;
    contrib.lblock      = blk.lblock;
    contrib.lblock_need = blk.lblock;
    contrib_valid       = 1'b0;
    case (state)
      ST_HEAD: begin
        contrib.included    = head.done_passes != '0;
        contrib.new_passes  = '0;
        contrib.zero_planes = head.zero_planes;
        contrib.lblock      = head.lblock;
        contrib.lblock_need = head.lblock;
        contrib_valid       = head_emit;
        if (item.band) begin
          contrib.op = COP_BAND;
        end else if (mode == MODE_ZBP) begin
          contrib.op = COP_LAYOUT;
        end else if (mode == MODE_INCL) begin
          contrib.op    = COP_MARK;
          contrib.first = (head.done_passes == '0) && (head_passes != '0);
        end
      end
      // every block is marked, so that the coder can follow the rows
      ST_MARK: begin
        contrib.op    = COP_MARK;
        contrib.first = !included && (blk.new_passes != '0);
        contrib_valid = 1'b1;
      end
      // one segment a beat, the head on the first
      ST_SEG_EMIT: begin
        contrib.first         = seg_emit == '0;
        contrib.last          = seg_emit + 1'b1 == seg_total;
        contrib.lblock_need   = seg_lblock;
        contrib.seg_count     = SEG_W'(1);
        contrib.seg_length[0] = (seg_emit == '0) ? seg_first_length : seg_rd_data[LEN_W-1:0];
        contrib.seg_log2[0]   = (seg_emit == '0) ? seg_first_log2 : seg_rd_data[LEN_W+2:LEN_W];
        contrib_valid         = (seg_emit == '0) || !seg_read_pending;
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Block state and step results
  // ---------------------------------------------------------------------------

  logic head_body;

  assign head_body = item_valid && (state == ST_HEAD) && !item.band && (mode == MODE_BODY);

  always_comb begin
    item_ready  = 1'b0;
    blk_wr_en   = 1'b0;
    blk_wr_addr = item.block;
    blk_wr_data = blk;
    mark_new    = 1'b0;
    body_valid  = 1'b0;
    body_add    = blk.new_length - blk.done_length;
    case (state)
      ST_HEAD: begin
        blk_wr_data = head;
        if (head_body) begin
          item_ready = 1'b1;
          blk_wr_en = head_now;
          blk_wr_data.done_passes = head.new_passes;
          blk_wr_data.done_length = head.new_length;
        end else if (head_emit && contrib_fire) begin
          item_ready = 1'b1;
          if (mode == MODE_INCL && !item.band) begin
            blk_wr_en = 1'b1;
            blk_wr_data.new_passes = head_passes;
            mark_new = head_passes > head.done_passes;
          end
        end
      end
      ST_MARK: begin
        if (contrib_fire) begin
          item_ready = 1'b1;
          blk_wr_en  = 1'b1;
          mark_new   = blk.new_passes > blk.done_passes;
        end
      end
      ST_SEG_EMIT: begin
        if (contrib_fire && contrib.last) begin
          item_ready = 1'b1;
          blk_wr_en = 1'b1;
          blk_wr_data.lblock = seg_lblock;
          body_valid = 1'b1;
        end
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state            <= ST_HEAD;
      blk              <= '0;
      scan_pass        <= '0;
      scan_end         <= '0;
      trunc_best       <= '0;
      seg_count        <= '0;
      seg_total        <= '0;
      seg_emit         <= '0;
      seg_start        <= '0;
      seg_lblock       <= '0;
      seg_first_length <= '0;
      seg_first_log2   <= '0;
      seg_read_pending <= 1'b0;
      entry_half       <= 1'b0;
    end else begin
      case (state)
        // a step with pass entries waits for them here
        ST_HEAD: begin
          blk        <= head;
          scan_pass  <= head.done_passes;
          trunc_best <= head.done_passes;
          seg_count  <= '0;
          seg_total  <= '0;
          seg_start  <= head.done_length;
          seg_lblock <= head.lblock;
          entry_half <= 1'b0;
          if (item_valid && !item.band && !head_emit && !head_body) begin
            if (mode == MODE_INCL) begin
              scan_end <= head.passes;
              state    <= ST_TRUNC;
            end else begin
              scan_end <= head.new_passes;
              state    <= ST_SEG_FETCH;
            end
          end
        end

        // Hull slopes fall along the block, so the last hull point at or above
        // the threshold is the truncation point.
        ST_TRUNC: begin
          if (beat_valid) begin
            entry_half <= entry_second && !entry_half;
            scan_pass  <= scan_pass + 1'b1;
            if (entry_above) begin
              trunc_best <= scan_pass + 1'b1;
            end
            if (entry_final) begin
              blk.new_passes <= entry_above ? scan_pass + 1'b1 : trunc_best;
              state          <= ST_MARK;
            end
          end
        end

        ST_MARK: begin
          if (contrib_fire) begin
            state <= ST_HEAD;
          end
        end

        // pass entries to codeword segments, one entry a clock
        ST_SEG_FETCH: begin
          if (beat_valid) begin
            entry_half <= entry_second && !entry_half;
            scan_pass  <= scan_pass + 1'b1;
            if (entry_closes) begin
              seg_total <= seg_total + 1'b1;
              seg_count <= '0;
              seg_start <= entry_end;
              if (seg_total == '0) begin
                seg_first_length <= entry_len;
                seg_first_log2   <= entry_log2;
              end
              if (entry_need > 6'(seg_lblock)) begin
                seg_lblock <= 5'(entry_need);
              end
            end else begin
              seg_count <= entry_passes;
            end
            if (entry_final) begin
              blk.new_length   <= entry_end;
              seg_emit         <= '0;
              seg_read_pending <= 1'b1;
              state            <= ST_SEG_EMIT;
            end
          end
        end

        // the first segment is held in flops, later ones come from the memory
        ST_SEG_EMIT: begin
          seg_read_pending <= 1'b0;
          if (contrib_fire) begin
            seg_read_pending <= 1'b1;
            if (contrib.last) begin
              state <= ST_HEAD;
            end else begin
              seg_emit <= seg_emit + 1'b1;
            end
          end
        end

        default: state <= ST_HEAD;
      endcase
    end
  end

endmodule
