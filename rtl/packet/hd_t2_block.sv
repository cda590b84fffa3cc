// =============================================================================
// hd_t2_block.sv
// One code block's step of a precinct walk
// =============================================================================

module hd_t2_block
  import hd_pkg::*;
  import hd_t2_pkg::*;
#(
    parameter bit DRY = 1'b0
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           flush,
    input  logic                           start,
    input  logic          [           1:0] mode,
    input  logic                           every,
    input  logic          [     SLOPE_W:0] threshold,
    input  logic                           fill_hit,
    input  logic          [    PASS_W-1:0] fill_passes,
    input  logic          [     LEN_W-1:0] fill_bytes,
    output logic                           fill_take,
    input  hd_blk_state_t                  blk_in,
    input  logic          [    ADDR_W-1:0] table_addr,
    input  logic          [    ADDR_W-1:0] code_addr,
    output logic                           done,
    output hd_blk_state_t                  blk,
    output logic          [     LEN_W-1:0] body_add,
    output logic                           contrib_valid,
    input  logic                           contrib_ready,
    output hd_contrib_t                    contrib,
    output logic                           req_valid,
    input  logic                           req_ready,
    output logic          [    ADDR_W-1:0] req_addr,
    output logic          [     LEN_W-1:0] req_bytes,
    input  logic                           beat_valid,
    output logic                           beat_take,
    input  logic          [AXI_DATA_W-1:0] beat_data,
    // pass entries are 8-byte aligned, so only bit 3 of the offset matters
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [           3:0] beat_lo,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [           4:0] beat_count
);

  localparam logic [1:0] MODE_ZBP = 2'd0;
  localparam logic [1:0] MODE_INCL = 2'd1;
  localparam logic [1:0] MODE_HDR = 2'd2;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_ACT,
    ST_TRUNC,
    ST_INCL_MIN,
    ST_SEG_FETCH,
    ST_SEG_EMIT,
    ST_DONE
  } state_e;

  state_e state;
  logic   included;
  logic   now;
  logic   every_step;
  logic   contrib_fire;
  logic   req_sent;
  logic   req_fire;

  assign included     = blk.done_passes != '0;
  assign now          = blk.new_passes > blk.done_passes;
  assign every_step   = every || (blk.passes == blk.done_passes);
  assign contrib_fire = contrib_valid && contrib_ready;
  assign req_fire     = req_valid && req_ready;
  assign done         = state == ST_DONE;
  assign fill_take    = (state == ST_ACT) && (mode == MODE_INCL) && fill_hit;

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
  // Header commands and reads
  // ---------------------------------------------------------------------------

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
      ST_ACT: begin
        if (mode == MODE_ZBP) begin
          contrib.op    = COP_LAYOUT;
          contrib_valid = 1'b1;
        end else if (mode == MODE_HDR) begin
          contrib_valid = !now;
        end
      end
      // every block is marked, so that the coder can follow the rows
      ST_INCL_MIN: begin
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
        contrib.seg_length[0] = seg_rd_data[LEN_W-1:0];
        contrib.seg_log2[0]   = seg_rd_data[LEN_W+2:LEN_W];
        contrib_valid         = !seg_read_pending;
      end
      default: ;
    endcase
  end

  always_comb begin
    req_valid = 1'b0;
    req_addr  = table_addr + 32'd16 + (ADDR_W'(blk.done_passes) << 3);
    req_bytes = LEN_W'(blk.new_passes - blk.done_passes) << 3;
    if (state == ST_ACT) begin
      case (mode)
        MODE_INCL: begin
          req_valid = !every_step && !fill_hit;
          req_bytes = LEN_W'(blk.passes - blk.done_passes) << 3;
        end
        MODE_HDR: req_valid = now && !req_sent;
        MODE_ZBP: ;
        default: begin
          req_valid = now && (blk.new_length != blk.done_length);
          req_addr  = code_addr + ADDR_W'(blk.done_length);
          req_bytes = blk.new_length - blk.done_length;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state            <= ST_IDLE;
      req_sent         <= 1'b0;
      body_add         <= '0;
      seg_read_pending <= 1'b0;
      entry_half       <= 1'b0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (start) begin
            blk      <= blk_in;
            req_sent <= 1'b0;
            body_add <= '0;
            state    <= ST_ACT;
          end
        end

        ST_ACT: begin
          case (mode)
            MODE_ZBP: begin
              if (contrib_fire) begin
                state <= ST_DONE;
              end
            end

            // fill record, every pass, or a threshold scan of the rest
            MODE_INCL: begin
              blk.filled <= fill_hit;
              if (fill_hit) begin
                blk.new_passes <= fill_passes;
                blk.new_length <= fill_bytes;
                state          <= ST_INCL_MIN;
              end else if (every_step) begin
                blk.new_passes <= every ? blk.passes : blk.done_passes;
                state          <= ST_INCL_MIN;
              end else if (req_fire) begin
                scan_pass  <= blk.done_passes;
                scan_end   <= blk.passes;
                trunc_best <= blk.done_passes;
                entry_half <= 1'b0;
                state      <= ST_TRUNC;
              end
            end

            // a block without new passes is one beat, else its pass
            // entries are read for the segments
            MODE_HDR: begin
              if (!now) begin
                if (contrib_fire) begin
                  state <= ST_DONE;
                end
              end else if (req_fire) begin
                req_sent   <= 1'b1;
                scan_pass  <= blk.done_passes;
                scan_end   <= blk.new_passes;
                seg_count  <= '0;
                seg_total  <= '0;
                seg_start  <= blk.done_length;
                seg_lblock <= blk.lblock;
                entry_half <= 1'b0;
                state      <= ST_SEG_FETCH;
              end
            end

            // Body reads are only queued here and drain behind the walk, so
            // read latency is paid once a packet.
            default: begin
              if (!now) begin
                state <= ST_DONE;
              end else if (blk.new_length == blk.done_length || req_fire) begin
                blk.done_passes <= blk.new_passes;
                blk.done_length <= blk.new_length;
                state           <= ST_DONE;
              end
            end
          endcase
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
              state          <= ST_INCL_MIN;
            end
          end
        end

        ST_INCL_MIN: begin
          if (contrib_fire) begin
            state <= ST_DONE;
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

        ST_SEG_EMIT: begin
          seg_read_pending <= 1'b0;
          if (contrib_fire) begin
            seg_read_pending <= 1'b1;
            if (contrib.last) begin
              blk.lblock <= seg_lblock;
              body_add   <= blk.new_length - blk.done_length;
              if (DRY) begin
                blk.done_passes <= blk.new_passes;
                blk.done_length <= blk.new_length;
              end
              state <= ST_DONE;
            end else begin
              seg_emit <= seg_emit + 1'b1;
            end
          end
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

endmodule
