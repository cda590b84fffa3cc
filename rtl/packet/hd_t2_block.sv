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

  logic [PASS_W-1:0] scan_pass;
  logic [PASS_W-1:0] scan_end;
  logic [PASS_W-1:0] trunc_best;
  logic [ LEN_W-1:0] trunc_length;
  logic [PASS_W-1:0] seg_count;
  logic [ LEN_W-1:0] seg_start;
  logic [       4:0] seg_lblock;

  // A beat holds two pass entries, both taken in one clock. Entry a is the
  // first one in range, b the second where the beat holds it.
  typedef struct packed {
    logic             valid;
    logic             final_pass;
    logic             closes;
    logic             above;
    logic [LEN_W-1:0] length;
    logic [LEN_W-1:0] seg_end;
    logic [LEN_W-1:0] seg_len;
    logic [2:0]       log2;
    logic [5:0]       need;
  } scan_t;

  // the reserved bits of a pass entry are not read
  /* verilator lint_off UNUSEDSIGNAL */
  hd_pass_entry_t entry_a;
  hd_pass_entry_t entry_b;
  /* verilator lint_on UNUSEDSIGNAL */
  // entry a is always present
  /* verilator lint_off UNUSEDSIGNAL */
  scan_t          a;
  /* verilator lint_on UNUSEDSIGNAL */
  scan_t          b;
  logic [ LEN_W-1:0] b_start;
  logic [PASS_W-1:0] b_count;

  assign entry_a = hd_pass_entry_t'(beat_data[64*int'(beat_lo[3])+:64]);
  assign entry_b = hd_pass_entry_t'(beat_data[127:64]);

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic scan_t scan_entry(input hd_pass_entry_t e, input logic present,
                                       input logic last_one, input logic [LEN_W-1:0] from,
                                       input logic [PASS_W-1:0] count, input logic cut,
                                       input logic [LEN_W-1:0] cut_end,
                                       input logic [SLOPE_W:0] thr);
    scan_t r;
    r.valid      = present;
    r.final_pass = last_one;
    r.closes     = e.term || last_one;
    r.above      = e.hull && ({1'b0, e.slope} >= thr);
    r.length     = e.length;
    // a cut pass ends at the record's byte count
    r.seg_end    = (cut && last_one) ? cut_end : e.length;
    r.seg_len    = r.seg_end - from;
    r.log2       = floor_log2(count + 1'b1);
    r.need       = (6'(bit_length(r.seg_len)) > 6'(r.log2)) ?
                   6'(bit_length(r.seg_len)) - 6'(r.log2) : 6'd0;
    return r;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    a = scan_entry(entry_a, 1'b1, scan_pass + 1'b1 == scan_end, seg_start, seg_count,
                   blk.s.filled, blk.s.new_length, threshold_l);
    b_start = a.closes ? a.seg_end : seg_start;
    b_count = a.closes ? '0 : seg_count + 1'b1;
    b = scan_entry(entry_b, !beat_lo[3] && (beat_count == 5'd16) && !a.final_pass,
                   scan_pass + PASS_W'(2) == scan_end, b_start, b_count, blk.s.filled,
                   blk.s.new_length, threshold_l);
  end

  assign beat_take = state inside {ST_TRUNC, ST_SEG_FETCH};

  // Lblock that the closed segments need so far
  logic [4:0] lblock_max;

  always_comb begin
    lblock_max = seg_lblock;
    if (a.closes && a.need > 6'(lblock_max)) lblock_max = 5'(a.need);
    if (b.valid && b.closes && b.need > 6'(lblock_max)) lblock_max = 5'(b.need);
  end

  // ---------------------------------------------------------------------------
  // Codeword segments, four a word
  // ---------------------------------------------------------------------------

  // Closed segments gather four at a time and go to the memory as one word.
  // A contribution's last segments stay in the gathering register, so a
  // contribution of up to four segments never reads the memory.
  localparam int unsigned SEG_FIELD = LEN_W + 3;
  localparam int unsigned WORDS_W = PASS_W - 1;

  typedef logic [SEG_FIELD-1:0] seg_t;

  seg_t   [3:0] gather;
  logic   [2:0] gathered;
  logic   [WORDS_W-1:0] words;
  logic   [WORDS_W-1:0] emit_word;
  logic         emit_pending;
  seg_t   [4:0] joined;
  logic   [2:0] joined_n;
  logic         word_write;
  seg_t   [3:0] word_rd;

  always_comb begin
    joined   = '0;
    joined_n = gathered;
    for (int i = 0; i < 4; i++) begin
      if (3'(i) < gathered) joined[i] = gather[i];
    end
    if (state == ST_SEG_FETCH && beat_valid) begin
      if (a.closes) begin
        joined[joined_n] = {a.log2, a.seg_len};
        joined_n = joined_n + 1'b1;
      end
      if (b.valid && b.closes) begin
        joined[joined_n] = {b.log2, b.seg_len};
        joined_n = joined_n + 1'b1;
      end
    end
  end

  assign word_write = joined_n >= 3'd4;

  hd_ram_2p #(
      .WIDTH (4 * SEG_FIELD),
      .DEPTH (1 << WORDS_W),
      .MASKED(1'b0)
  ) u_segments (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(emit_word),
      .rd_data(word_rd),
      .wr_en  (word_write),
      .wr_addr(words),
      .wr_data(joined[3:0]),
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
      // four segments a beat, the head on the first
      ST_SEG_EMIT: begin
        contrib.first       = emit_word == '0;
        contrib.last        = (emit_word == words) ||
                              ((emit_word + 1'b1 == words) && (gathered == '0));
        contrib.lblock_need = seg_lblock;
        if (emit_word == words) begin
          contrib.seg_count = SEG_W'(gathered);
          for (int i = 0; i < 4; i++) begin
            contrib.seg_length[i] = gather[i][LEN_W-1:0];
            contrib.seg_log2[i]   = gather[i][SEG_FIELD-1-:3];
          end
          contrib_valid = 1'b1;
        end else begin
          contrib.seg_count = SEG_W'(4);
          for (int i = 0; i < 4; i++) begin
            contrib.seg_length[i] = word_rd[i][LEN_W-1:0];
            contrib.seg_log2[i]   = word_rd[i][SEG_FIELD-1-:3];
          end
          contrib_valid = !emit_pending;
        end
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
      seg_start        <= '0;
      seg_lblock       <= '0;
      gather           <= '0;
      gathered         <= '0;
      words            <= '0;
      emit_word        <= '0;
      emit_pending     <= 1'b0;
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
          seg_start    <= head.s.done_length;
          seg_lblock   <= head.s.lblock;
          gathered     <= '0;
          words        <= '0;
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
            scan_pass <= scan_pass + (b.valid ? PASS_W'(2) : PASS_W'(1));
            if (b.valid && b.above) begin
              trunc_best   <= scan_pass + PASS_W'(2);
              trunc_length <= b.length;
            end else if (a.above) begin
              trunc_best   <= scan_pass + 1'b1;
              trunc_length <= a.length;
            end
            if (a.final_pass || (b.valid && b.final_pass)) begin
              if (b.valid && b.above) begin
                blk.s.new_passes <= scan_pass + PASS_W'(2);
                blk.s.new_length <= b.length;
              end else if (a.above) begin
                blk.s.new_passes <= scan_pass + 1'b1;
                blk.s.new_length <= a.length;
              end else begin
                blk.s.new_passes <= trunc_best;
                blk.s.new_length <= trunc_length;
              end
              state <= ST_MARK;
            end
          end
        end

        ST_MARK: begin
          if (contrib_fire) begin
            state <= ST_HEAD;
          end
        end

        // pass entries to codeword segments, two entries a clock
        ST_SEG_FETCH: begin
          if (beat_valid) begin
            scan_pass <= scan_pass + (b.valid ? PASS_W'(2) : PASS_W'(1));
            if (b.valid) begin
              seg_start <= b.closes ? b.seg_end : b_start;
              seg_count <= b.closes ? '0 : b_count + 1'b1;
            end else begin
              seg_start <= a.closes ? a.seg_end : seg_start;
              seg_count <= a.closes ? '0 : seg_count + 1'b1;
            end
            seg_lblock <= lblock_max;
            if (word_write) begin
              words     <= words + 1'b1;
              gather[0] <= joined[4];
              gathered  <= joined_n - 3'd4;
            end else begin
              gather   <= joined[3:0];
              gathered <= joined_n;
            end
            if (a.final_pass || (b.valid && b.final_pass)) begin
              blk.s.new_length <= b.valid ? b.seg_end : a.seg_end;
              emit_word        <= '0;
              emit_pending     <= 1'b1;
              state            <= ST_SEG_EMIT;
            end
          end
        end

        // a word a beat from the memory, the gathered segments last
        ST_SEG_EMIT: begin
          emit_pending <= 1'b0;
          if (contrib_fire) begin
            emit_pending <= 1'b1;
            if (contrib.last) begin
              state <= ST_HEAD;
            end else begin
              emit_word <= emit_word + 1'b1;
            end
          end
        end

        default: state <= ST_HEAD;
      endcase
    end
  end

endmodule
