// =============================================================================
// hd_t2_block.sv
// Walk steps in order: truncation, contributions, packet ends, block state
// =============================================================================

module hd_t2_block
  import hd_pkg::*;
  import hd_t2_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      flush,
    // tile start: the packet count starts again
    input  logic                                      start,
    input  logic          [LAYERS_MAX-1:0]            every,
    input  logic          [LAYERS_MAX-1:0][SLOPE_W:0] threshold,
    input  logic                                      item_valid,
    output logic                                      item_ready,
    input  hd_t2_entry_t                              item,
    // operations towards the coder
    output logic                                      contrib_valid,
    input  logic                                      contrib_ready,
    output hd_contrib_t                               contrib,
    output logic                                      contrib_nonempty,
    output logic          [                     15:0] contrib_packet,
    output logic                                      blk_wr_en,
    output logic          [             BLOCK_W-1:0] blk_wr_addr,
    output hd_t2_state_t                              blk_wr_data,
    // an empty packet skips its code and body walks
    output logic                                      skip_valid,
    output logic          [                      3:0] skip_tag,
    // each packet's tile-part bin and layer at its open, its body bytes at
    // its close
    output logic                                      open_valid,
    input  logic                                      open_ready,
    output logic                                      close_valid,
    input  logic                                      close_ready,
    output logic          [                     31:0] close_body,
    // pass entries
    input  logic                                      beat_valid,
    output logic                                      beat_take,
    input  logic          [            AXI_DATA_W-1:0] beat_data,
    // pass entries are 8-byte aligned, so only bit 3 of the offset matters
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [                      3:0] beat_lo,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [                      4:0] beat_count,
    output logic                                      busy
);

  typedef enum logic [2:0] {
    ST_HEAD,
    ST_TRUNC,
    ST_MARK,
    ST_SEG_FETCH,
    ST_SEG_EMIT
  } state_e;

  state_e                     state;
  hd_t2_state_t               blk;
  hd_t2_state_t               head;
  // the position and packet fields of a step go to the coder from the engine
  /* verilator lint_off UNUSEDSIGNAL */
  hd_t2_step_t                st;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       included;
  logic                       head_now;
  logic                       contrib_fire;
  logic          [PASS_W-1:0] head_passes;
  logic          [ LEN_W-1:0] head_length;
  logic                       is_block;
  logic                       every_l;
  logic          [ SLOPE_W:0] threshold_l;
  logic                       any_new;
  logic                       skipping;
  logic          [      31:0] body_bytes;
  logic          [      15:0] packet_index;

  assign head         = item.blk;
  assign st           = item.step;
  assign is_block     = st.kind == WK_BLOCK;
  assign every_l      = every[st.layer];
  assign threshold_l  = threshold[st.layer];
  assign included     = blk.s.done_passes != '0;
  assign head_now     = head.s.new_passes > head.s.done_passes;
  assign contrib_fire = contrib_valid && contrib_ready;
  assign busy         = item_valid || (state != ST_HEAD);

  // a step without pass entries takes the record or every_pass point
  assign head_passes  = head.s.filled ? head.s.new_passes :
                        every_l ? head.s.passes : head.s.done_passes;
  assign head_length  = head.s.filled ? head.s.new_length :
                        every_l ? head.final_length : head.s.done_length;

  // ---------------------------------------------------------------------------
  // Pass entries and codeword segments
  // ---------------------------------------------------------------------------

  logic           [PASS_W-1:0] scan_pass;
  logic           [PASS_W-1:0] scan_end;
  logic           [PASS_W-1:0] trunc_best;
  logic           [ LEN_W-1:0] trunc_length;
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
  assign entry_above = entry.hull && ({1'b0, entry.slope} >= threshold_l);
  // a cut pass ends at the record's byte count
  assign entry_end = (blk.s.filled && entry_final) ? blk.s.new_length : entry.length;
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
  // One codeword segment without pass entries
  // ---------------------------------------------------------------------------

  // Where the style ends no segment inside a contribution, the contribution
  // is one segment from the bytes already sent to the end of its last pass,
  // which the marking step has kept in the block state.
  logic [LEN_W-1:0]  one_len;
  logic [PASS_W-1:0] one_passes;
  logic [       2:0] one_log2;
  logic [       5:0] one_bits;
  logic [       5:0] one_need;
  logic [       4:0] one_lblock;

  assign one_len    = head.s.new_length - head.s.done_length;
  assign one_passes = head.s.new_passes - head.s.done_passes;
  assign one_log2   = floor_log2(one_passes);
  assign one_bits   = 6'(bit_length(one_len));
  assign one_need   = (one_bits > 6'(one_log2)) ? one_bits - 6'(one_log2) : 6'd0;
  assign one_lblock = (one_need > 6'(head.s.lblock)) ? 5'(one_need) : head.s.lblock;

  // ---------------------------------------------------------------------------
  // Contributions and packet ends
  // ---------------------------------------------------------------------------

  logic head_emit;
  logic head_drop;
  logic head_code;
  logic head_pass;

  // a code step with one segment leaves in the clock it arrives
  assign head_code = item_valid && state == ST_HEAD && is_block && st.walk == WM_CODE &&
                     !skipping && head_now && !item.read;

  // steps of an empty packet's code and body walks leave without effect
  assign head_drop = item_valid && state == ST_HEAD && skipping &&
                     ((st.kind == WK_BAND && st.walk == WM_CODE) ||
                      (st.kind == WK_BLOCK && st.walk inside {WM_CODE, WM_BODY}));

  // steps that leave in the clock they arrive without an operation
  assign head_pass = item_valid && state == ST_HEAD && !head_drop &&
                     ((is_block && st.walk == WM_BODY) || st.kind == WK_END);

  // steps that leave in the clock they arrive with an operation
  always_comb begin
    head_emit = 1'b0;
    if (item_valid && state == ST_HEAD && !head_drop) begin
      case (st.kind)
        WK_BAND, WK_OPEN, WK_CLOSE: head_emit = 1'b1;
        WK_BLOCK: begin
          case (st.walk)
            WM_LAYOUT: head_emit = 1'b1;
            WM_MARK:   head_emit = !item.read;
            WM_CODE:   head_emit = !head_now || !item.read;
            default:   ;
          endcase
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    contrib             = '0;
    contrib.op          = COP_CODE;
    contrib.first       = 1'b1;
    contrib.last        = 1'b1;
    contrib.included    = included;
    contrib.new_passes  = blk.s.new_passes - blk.s.done_passes;
    contrib.zero_planes = blk.s.zero_planes;
    contrib.lblock      = blk.s.lblock;
    contrib.lblock_need = blk.s.lblock;
    contrib_valid       = 1'b0;
    case (state)
      ST_HEAD: begin
        contrib.included    = head.s.done_passes != '0;
        contrib.new_passes  = '0;
        contrib.zero_planes = head.s.zero_planes;
        contrib.lblock      = head.s.lblock;
        contrib.lblock_need = head.s.lblock;
        contrib_valid       = head_emit &&
                              !(st.kind == WK_OPEN && !open_ready) &&
                              !(st.kind == WK_CLOSE && !close_ready);
        case (st.kind)
          WK_BAND:  contrib.op = COP_BAND;
          WK_OPEN:  contrib.op = COP_OPEN;
          WK_CLOSE: contrib.op = COP_CLOSE;
          default: begin
            if (st.walk == WM_LAYOUT) begin
              contrib.op = COP_LAYOUT;
            end else if (st.walk == WM_MARK) begin
              contrib.op    = COP_MARK;
              contrib.first = (head.s.done_passes == '0) && (head_passes != '0);
            end else if (head_now) begin
              contrib.new_passes    = one_passes;
              contrib.lblock_need   = one_lblock;
              contrib.seg_count     = SEG_W'(1);
              contrib.seg_length[0] = one_len;
              contrib.seg_log2[0]   = one_log2;
            end
          end
        endcase
      end
      // every block is marked, so that the coder can follow the rows
      ST_MARK: begin
        contrib.op    = COP_MARK;
        contrib.first = !included && (blk.s.new_passes != '0);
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

  assign contrib_nonempty = any_new;
  assign contrib_packet   = packet_index;

  assign skip_valid  = item_valid && state == ST_HEAD && st.kind == WK_OPEN && contrib_fire &&
                       !any_new;
  assign skip_tag    = st.tag;
  assign open_valid  = item_valid && state == ST_HEAD && st.kind == WK_OPEN && contrib_fire;
  assign close_valid = item_valid && state == ST_HEAD && st.kind == WK_CLOSE && contrib_fire;
  assign close_body  = body_bytes;

  // ---------------------------------------------------------------------------
  // Block state and step results
  // ---------------------------------------------------------------------------

  logic mark_new;
  logic body_valid;
  logic [LEN_W-1:0] body_add;

  always_comb begin
    item_ready  = 1'b0;
    blk_wr_en   = 1'b0;
    blk_wr_addr = st.block;
    blk_wr_data = blk;
    mark_new    = 1'b0;
    body_valid  = 1'b0;
    body_add    = blk.s.new_length - blk.s.done_length;
    case (state)
      ST_HEAD: begin
        blk_wr_data = head;
        if (head_drop) begin
          item_ready = 1'b1;
        end else if (head_pass) begin
          item_ready = 1'b1;
          if (is_block) begin
            blk_wr_en = head_now;
            blk_wr_data.s.done_passes = head.s.new_passes;
            blk_wr_data.s.done_length = head.s.new_length;
          end
        end else if (head_emit && contrib_fire) begin
          item_ready = 1'b1;
          if (is_block && st.walk == WM_MARK) begin
            blk_wr_en = 1'b1;
            blk_wr_data.s.new_passes = head_passes;
            if (!head.s.filled) begin
              blk_wr_data.s.new_length = head_length;
            end
            mark_new = head_passes > head.s.done_passes;
          end
          if (head_code) begin
            blk_wr_en = 1'b1;
            blk_wr_data.s.lblock = one_lblock;
            body_valid = 1'b1;
            body_add = one_len;
          end
        end
      end
      ST_MARK: begin
        if (contrib_fire) begin
          item_ready = 1'b1;
          blk_wr_en  = 1'b1;
          mark_new   = blk.s.new_passes > blk.s.done_passes;
        end
      end
      ST_SEG_EMIT: begin
        if (contrib_fire && contrib.last) begin
          item_ready = 1'b1;
          blk_wr_en = 1'b1;
          blk_wr_data.s.lblock = seg_lblock;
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
      trunc_length     <= '0;
      seg_count        <= '0;
      seg_total        <= '0;
      seg_emit         <= '0;
      seg_start        <= '0;
      seg_lblock       <= '0;
      seg_first_length <= '0;
      seg_first_log2   <= '0;
      seg_read_pending <= 1'b0;
      entry_half       <= 1'b0;
      any_new          <= 1'b0;
      skipping         <= 1'b0;
      body_bytes       <= '0;
      packet_index     <= '0;
    end else begin
      // packet state: new contributions of the marking walk, the skip of an
      // empty packet, and the body bytes of the code walk
      if (mark_new) begin
        any_new <= 1'b1;
      end
      if (body_valid) begin
        body_bytes <= body_bytes + 32'(body_add);
      end
      if (open_valid) begin
        any_new      <= 1'b0;
        skipping     <= !any_new;
        packet_index <= packet_index + 1'b1;
      end
      if (close_valid) begin
        body_bytes <= '0;
      end
      if (item_valid && item_ready && st.kind == WK_END) begin
        skipping <= 1'b0;
      end
      if (start) begin
        packet_index <= '0;
      end

      case (state)
        // a step with pass entries waits for them here
        ST_HEAD: begin
          blk          <= head;
          scan_pass    <= head.s.done_passes;
          trunc_best   <= head.s.done_passes;
          trunc_length <= head.s.done_length;
          seg_count    <= '0;
          seg_total    <= '0;
          seg_start    <= head.s.done_length;
          seg_lblock   <= head.s.lblock;
          entry_half   <= 1'b0;
          if (item_valid && is_block && item.read && !head_drop) begin
            if (st.walk == WM_MARK) begin
              scan_end <= head.s.passes;
              state    <= ST_TRUNC;
            end else begin
              scan_end <= head.s.new_passes;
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
              trunc_best   <= scan_pass + 1'b1;
              trunc_length <= entry.length;
            end
            if (entry_final) begin
              blk.s.new_passes <= entry_above ? scan_pass + 1'b1 : trunc_best;
              blk.s.new_length <= entry_above ? entry.length : trunc_length;
              state            <= ST_MARK;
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
              blk.s.new_length <= entry_end;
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
