// =============================================================================
// hd_rate_step.sv
// Four passes of a block window in one step
// =============================================================================

module hd_rate_step
  import hd_pkg::*;
  import hd_rate_pkg::*;
(
    input  hd_rate_scan_e                           mode,
    input  logic          [THRESH_W-1:0]            threshold,
    input  logic          [  PASS_W-1:0]            window_end,
    input  logic                                    open_end,
    input  hd_rate_slot_t                           running,
    input  logic          [         3:0][     63:0] group,
    output hd_rate_slot_t                           next,
    output logic                                    accepted,
    output hd_rate_slot_t                           point,
    output logic                                    finished,
    output logic          [         3:0]            closes,
    output logic          [         3:0][LEN_W-1:0] close_length,
    output logic          [         3:0][      2:0] close_log2,
    // floor(log2 p) of the segments closed up to the point or the stop
    output logic          [         5:0]            logs
);

  hd_rate_entry_t [3:0]              entry;
  logic           [3:0]              in_window;
  logic           [3:0]              accept;
  logic           [3:0]              stop;
  logic           [3:0][ PASS_W-1:0] pass;
  logic           [3:0][ PASS_W-1:0] seg_first;
  logic           [3:0][  LEN_W-1:0] seg_byte;
  logic           [3:0][ PASS_W-1:0] seg_passes;
  logic           [3:0][WIDTH_W-1:0] seg_width;
  hd_rate_slot_t  [3:0]              after;

  // ---------------------------------------------------------------------------
  // Segment closings
  // ---------------------------------------------------------------------------

  // The start of each pass's segment is picked by muxes from the segment
  // ends earlier in the group, so the four closings are formed side by side.
  always_comb begin
    for (int j = 0; j < 4; j++) begin
      entry[j]     = hd_rate_entry_t'(group[j]);
      pass[j]      = running.passes + PASS_W'(j);
      in_window[j] = pass[j] < window_end;
      seg_first[j] = running.open_pass;
      seg_byte[j]  = running.open_byte;
      for (int i = 0; i < j; i++) begin
        if (entry[i].term) begin
          seg_first[j] = pass[i] + 1'b1;
          seg_byte[j]  = entry[i].length;
        end
      end
      seg_passes[j] = pass[j] - seg_first[j] + 1'b1;
      seg_width[j] = segment_width(entry[j].length - seg_byte[j], seg_passes[j]);
      closes[j] = in_window[j] && entry[j].term && !(open_end && pass[j] + 1'b1 == window_end);
      close_length[j] = entry[j].length - seg_byte[j];
      close_log2[j] = hd_t2_pkg::floor_log2(seg_passes[j]);
    end
  end

  // ---------------------------------------------------------------------------
  // Terms after each pass
  // ---------------------------------------------------------------------------

  always_comb begin
    hd_rate_slot_t terms;
    terms = running;
    for (int j = 0; j < 4; j++) begin
      terms.passes = pass[j] + 1'b1;
      terms.length = entry[j].length;
      if (entry[j].term) begin
        terms.segments  = terms.segments + 1'b1;
        terms.width     = (seg_width[j] > terms.width) ? seg_width[j] : terms.width;
        terms.open_pass = pass[j] + 1'b1;
        terms.open_byte = entry[j].length;
      end
      after[j] = terms;
    end
  end

  // ---------------------------------------------------------------------------
  // Point selection
  // ---------------------------------------------------------------------------

  // Hull slopes fall along a block, so the hull points at or above a
  // threshold are a prefix of its hull points.
  always_comb begin
    for (int j = 0; j < 4; j++) begin
      case (mode)
        SCAN_THRESHOLD: begin
          accept[j] = in_window[j] && entry[j].hull && ({1'b0, entry[j].slope} >= threshold);
          stop[j]   = in_window[j] && entry[j].hull && ({1'b0, entry[j].slope} < threshold);
        end
        SCAN_NEXT_HULL: begin
          accept[j] = in_window[j] && entry[j].hull;
          stop[j]   = accept[j];
        end
        default: begin
          accept[j] = in_window[j];
          stop[j]   = 1'b0;
        end
      endcase
    end
    for (int j = 1; j < 4; j++) begin
      if (stop[j-1]) begin
        stop[j]   = 1'b1;
        accept[j] = 1'b0;
      end
    end

    accepted = |accept;
    point    = after[0];
    for (int j = 1; j < 4; j++) begin
      if (accept[j]) point = after[j];
    end

    next     = after[3];
    finished = stop[3] || !in_window[3] || (pass[3] + 1'b1 == window_end);

    logs = closes[0] ? 6'(close_log2[0]) : '0;
    for (int j = 1; j < 4; j++) begin
      if (closes[j] && !stop[j-1]) begin
        logs = logs + 6'(close_log2[j]);
      end
    end
  end

endmodule
