// =============================================================================
// hd_rate_beat.sv
// Coder operation of the block in hand
// =============================================================================

module hd_rate_beat
  import hd_pkg::*;
  import hd_t2_pkg::*;
  import hd_rate_pkg::*;
(
    // operation in hand
    input  logic                                              trial_pending,
    input  logic                                              active,
    input  logic                                              starting,
    input  logic                                              segmenting,
    input  logic                                              quiet,
    input  logic                                              mark_now,
    input  hd_coder_op_e                                      op,
    input  logic                                              commit,
    input  logic                                              sop,
    input  logic                                              eph,
    input  logic                                              nonempty,
    input  logic                   [         15:0]            packet,
    input  logic                   [          4:0]            layer,
    input  logic                   [   CELL_W-1:0]            width,
    input  logic                   [   CELL_W-1:0]            height,
    input  logic                   [  BLOCK_W-1:0]            base,
    input  logic                   [   CELL_W-1:0]            x,
    input  logic                   [   CELL_W-1:0]            y,
    // block state
    // the pass count and cache index of the record are not read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  hd_rate_block_t                                    rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hd_rate_slot_t                                     trial_slot,
    input  logic                   [   PASS_W-1:0]            mark_passes,
    // segment beats of a contribution of several segments
    input  logic                                              beat_valid,
    input  logic                                              beat_first,
    input  logic                                              beat_last,
    input  logic                   [    SEG_W-1:0]            beat_count,
    input  logic                   [SEGS_BEAT-1:0][LEN_W-1:0] beat_length,
    input  logic                   [SEGS_BEAT-1:0][      2:0] beat_log2,
    input  logic                                              emit,
    output logic                                              done,
    output logic                                              contributes,
    output logic                                              one_beat,
    output logic                                              open_segment,
    output logic                   [    LEN_W-1:0]            open_length,
    output logic                   [   PASS_W-1:0]            open_passes,
           hd_t2_contrib_if.source                            contrib
);

  // ---------------------------------------------------------------------------
  // Contribution of the block in hand
  // ---------------------------------------------------------------------------

  logic [   PASS_W-1:0] new_passes;
  logic [  WIDTH_W-1:0] need;
  logic [    LEN_W-1:0] single_length;
  logic [SEG_LEN_W-1:0] single_low;
  logic [SEG_LEN_W-1:0] open_low;
  logic [          2:0] single_log2;
  logic                 coder_ready;

  // Equality tests rather than differences decide the operation, and byte
  // differences keep the width of a block's offsets, because the slot read
  // data arrives late in the clock.
  always_comb begin
    new_passes = trial_slot.passes - rec.sent_passes;
    contributes = trial_slot.passes != rec.sent_passes;
    open_passes = trial_slot.passes - trial_slot.open_pass;
    open_segment = trial_slot.passes != trial_slot.open_pass;
    open_low = SEG_LEN_W'(trial_slot.length) - SEG_LEN_W'(trial_slot.open_byte);
    open_length = LEN_W'(open_low);
    need = contribution_width(trial_slot);

    // A single segment is either the open one or one closed at the end, and
    // runs from the committed end in both cases.
    one_beat = trial_slot.segments == '0 || (trial_slot.segments == PASS_W'(1) && !open_segment);
    single_low = SEG_LEN_W'(trial_slot.length) - SEG_LEN_W'(rec.sent_bytes);
    single_length = LEN_W'(single_low);
    single_log2 = hd_t2_pkg::floor_log2(new_passes);
  end

  // A search marks blocks without the coder.
  assign coder_ready = contrib.ready || quiet;

  // ---------------------------------------------------------------------------
  // Coder side
  // ---------------------------------------------------------------------------

  always_comb begin
    contrib.valid       = 1'b0;
    contrib.op          = op;
    contrib.trial       = !commit && op != COP_LAYOUT;
    contrib.sop         = sop;
    contrib.eph         = eph;
    contrib.nonempty    = nonempty;
    contrib.packet      = packet;
    contrib.layer       = layer;
    contrib.width       = width;
    contrib.height      = height;
    contrib.base        = base;
    contrib.x           = x;
    contrib.y           = y;
    contrib.first       = 1'b1;
    contrib.last        = 1'b1;
    contrib.included    = rec.sent_passes != '0;
    contrib.new_passes  = new_passes;
    contrib.zero_planes = rec.zero_planes;
    contrib.lblock      = rec.lblock;
    contrib.lblock_need = 5'(need);
    contrib.seg_count   = '0;
    contrib.seg_length  = '0;
    contrib.seg_log2    = '0;
    done                = 1'b0;

    if (trial_pending) begin
      contrib.op    = COP_TRIAL;
      contrib.valid = 1'b1;
    end else if (active) begin
      case (op)
        COP_MARK: begin
          contrib.first = (rec.sent_passes == '0) && (mark_passes != rec.sent_passes);
          contrib.valid = mark_now;
          done          = mark_now && coder_ready;
        end

        COP_LAYOUT: begin
          contrib.valid = 1'b1;
          done          = coder_ready;
        end

        COP_CODE: begin
          if (starting) begin
            contrib.valid = one_beat || !contributes;
            if (contributes) begin
              contrib.seg_count     = SEG_W'(1);
              contrib.seg_length[0] = single_length;
              contrib.seg_log2[0]   = single_log2;
            end
            done = contrib.valid && contrib.ready;
          end else if (segmenting) begin
            contrib.valid      = beat_valid;
            contrib.first      = beat_first;
            contrib.last       = beat_last;
            contrib.seg_count  = beat_count;
            contrib.seg_length = beat_length;
            contrib.seg_log2   = beat_log2;
            done               = emit && beat_last;
          end
        end

        default: begin
          contrib.valid = 1'b1;
          done          = coder_ready;
        end
      endcase
      if (quiet) begin
        contrib.valid = 1'b0;
      end
    end
  end

endmodule
