// =============================================================================
// hd_bpc_pkg.sv
// Bit-plane coder types and context tables
// =============================================================================

package hd_bpc_pkg;

  import hd_pkg::*;

  // ---------------------------------------------------------------------------
  // Memory organization
  // ---------------------------------------------------------------------------

  localparam int unsigned BANK_W = 2;
  localparam int unsigned BANKS = 1 << BANK_W;

  // Reads of a window go to the coefficient banks for the rows of the stripe
  // and to two row memories for the rows above and below it, which hold the
  // last and the first row of every stripe in a short form.
  localparam int unsigned READ_BANK_W = 3;
  localparam int unsigned READ_BANKS = BANKS + 2;
  localparam logic [READ_BANK_W-1:0] LAST_ROWS = READ_BANK_W'(BANKS);
  localparam logic [READ_BANK_W-1:0] FIRST_ROWS = READ_BANK_W'(BANKS + 1);
  localparam int unsigned ETA_WRITES = 6;
  localparam int unsigned WIN_ROWS = 6;
  localparam int unsigned WIN_COLS = 9;
  localparam int unsigned ETA_TAG_W = PLANE_W;
  localparam logic [ETA_TAG_W-1:0] ETA_TAG_NONE = '1;
  localparam int unsigned ETA_W = 4 + ETA_TAG_W;
  localparam int unsigned NB_W = PLANE_W;
  localparam int unsigned SUMMARY_W = 2 * NB_W;
  localparam int unsigned SUMMARY_GROUPS = 4;
  localparam int unsigned SUMMARY_WORD_W = SUMMARY_GROUPS * SUMMARY_W;

  // A row memory word holds four samples of a row as sign, ROI flag and the
  // bit count of the magnitude, and the visited flags with the plane tag.
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned EDGE_SAMPLE_W = COUNT_W + 2;
  localparam int unsigned EDGE_DATA_W = 4 * EDGE_SAMPLE_W;
  localparam int unsigned EDGE_WORD_W = EDGE_DATA_W + ETA_W;

  // Contexts as numbered on the symbol stream
  localparam logic [CX_W-1:0] CX_SIGN_BASE = CX_W'(9);
  localparam logic [CX_W-1:0] CX_MR_FIRST = CX_W'(14);
  localparam logic [CX_W-1:0] CX_MR_NEIGHBOUR = CX_W'(15);
  localparam logic [CX_W-1:0] CX_MR_LATER = CX_W'(16);
  localparam logic [CX_W-1:0] CX_RUN = CX_W'(17);
  localparam logic [CX_W-1:0] CX_UNIFORM = CX_W'(18);

  // Symbol slots of one stripe column, in emission order
  localparam int unsigned SLOT_RUN = 0;
  localparam int unsigned SLOT_UNI_HI = 1;
  localparam int unsigned SLOT_UNI_LO = 2;
  localparam int unsigned SLOT_ROW0 = 3;
  localparam int unsigned SLOTS = 11;

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------

  // One sample as a pass sees it in its plane
  typedef struct packed {
    logic       valid;
    logic       sig_before;
    logic       bit_now;
    logic       refined;
    logic       sign;
    logic       eta;
    logic       no_dist;
    logic [5:0] dist_index;
  } hd_bpc_sample_t;

  typedef struct packed {
    logic            valid;
    logic            raw;
    logic [CX_W-1:0] cx;
    logic            d;
  } hd_bpc_slot_t;

  // Magnitude shifts of one plane, for background and ROI samples
  typedef struct packed {
    logic [PLANE_W-1:0] shift_bg;
    logic [PLANE_W-1:0] shift_roi;
    logic               roi_low;
    logic               roi_edge;
  } hd_bpc_masks_t;

  // Progress of a pass as seen by the passes behind it
  typedef struct packed {
    logic [PLANE_W-1:0] plane;
    logic               active;
    logic               scanned;
    logic [7:0]         stripe;
    logic [7:0]         column;
  } hd_bpc_progress_t;

  // A symbol queue entry keeps only the fields its operation uses: context
  // and decision, the decision alone of a raw symbol, or the pass-end flags.
  typedef struct packed {
    hd_sym_op_e    op;
    logic [CX_W:0] payload;
  } hd_bpc_queued_t;

  // ---------------------------------------------------------------------------
  // Functions
  // ---------------------------------------------------------------------------

  function automatic hd_bpc_queued_t queue_pack(input hd_sym_t sym);
    hd_bpc_queued_t entry;
    entry.op = sym.op;
    entry.payload = (sym.op == SYM_PASS_END) ? (CX_W + 1)'({sym.term, sym.reset, sym.raw_next}) :
        {sym.cx, sym.d};
    return entry;
  endfunction

  function automatic hd_sym_t queue_unpack(input hd_bpc_queued_t entry);
    hd_sym_t sym;
    sym    = '0;
    sym.op = entry.op;
    if (entry.op == SYM_PASS_END) begin
      {sym.term, sym.reset, sym.raw_next} = entry.payload[2:0];
    end else begin
      {sym.cx, sym.d} = entry.payload;
    end
    return sym;
  endfunction

  // Bank of a beat address. The row stride (1 to 16 beats) is unknown during
  // the fill, so the bank is (a[5:4] + a[3:2] - a[1:0]) mod 4, which for
  // every stride places the four rows of a stripe in four banks and the rows
  // above and below a stripe in two different banks. A window of six rows
  // then takes two reads of each of two banks and one of the others.
  // The top beat bits leave the bank unchanged for every stride.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BANK_W-1:0] bank_of(input logic [9:0] beat);
    return beat[5:4] + beat[3:2] - beat[1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Plane numbers are kept narrow and signed, so an ROI plane below the
  // shift is a negative value.
  typedef logic signed [PLANE_W+1:0] hd_bpc_plane_t;

  function automatic hd_bpc_masks_t plane_masks(input logic [PLANE_W-1:0] plane,
                                                input logic [4:0] shift);
    hd_bpc_masks_t masks;
    hd_bpc_plane_t plane_roi;
    plane_roi       = hd_bpc_plane_t'({2'b00, plane}) - hd_bpc_plane_t'({3'b000, shift});
    masks.shift_bg  = plane;
    masks.shift_roi = (plane_roi < 0) ? '0 : PLANE_W'(plane_roi);
    masks.roi_low   = (plane_roi < 0);
    masks.roi_edge  = (plane_roi == -1);
    return masks;
  endfunction

  // One shift brings the plane bit of the coded magnitude to bit 5, with the
  // five bits below it under it and everything above it above. An ROI sample
  // in a plane below the shift has no plane bit and is significant before it
  // when its magnitude is not zero.
  function automatic hd_bpc_sample_t decode(input logic [COEF_W-1:0] word, input logic valid,
                                            input hd_bpc_masks_t masks);
    hd_bpc_sample_t             sample;
    logic                       roi;
    logic                       low;
    logic           [MAG_W+4:0] aligned;
    roi = word[COEF_ROI_BIT];
    low = roi && masks.roi_low;
    aligned = {word[MAG_W-1:0], 5'd0} >> (roi ? masks.shift_roi : masks.shift_bg);
    sample.valid = valid;
    sample.sig_before = valid && ((|aligned[MAG_W+4:6]) || (low && aligned[5]));
    sample.bit_now = valid && aligned[5] && !low;
    sample.refined    = valid && ((|aligned[MAG_W+4:7]) || (low && aligned[6]) ||
                                  (low && !masks.roi_edge && aligned[5]));
    sample.sign = word[COEF_SIGN_BIT];
    sample.eta = 1'b0;
    sample.no_dist = low;
    sample.dist_index = aligned[5:0];
    return sample;
  endfunction

  // bit count of a stored magnitude, zero for a zero magnitude
  function automatic logic [COUNT_W-1:0] bit_count(input logic [MAG_W-1:0] magnitude);
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int t = 0; t < MAG_W; t++) begin
      if (magnitude[t]) count = COUNT_W'(t + 1);
    end
    return count;
  endfunction

  function automatic logic [EDGE_SAMPLE_W-1:0] edge_sample(input logic [COEF_W-1:0] word);
    return {word[COEF_SIGN_BIT], word[COEF_ROI_BIT], bit_count(word[MAG_W-1:0])};
  endfunction

  // A sample of the row above or below a stripe is seen only through its
  // significance, its plane bit when not yet significant, and its sign, which
  // the bit count gives as the full magnitude does. The plane bit of a
  // sample already significant reads as zero.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic hd_bpc_sample_t edge_decode(input logic [EDGE_SAMPLE_W-1:0] packed_sample,
                                                 input hd_bpc_masks_t masks);
    hd_bpc_sample_t               sample;
    logic                         roi;
    logic                         low;
    logic           [PLANE_W+1:0] count;
    logic           [PLANE_W+1:0] shift;
    roi               = packed_sample[COUNT_W];
    low               = roi && masks.roi_low;
    count             = (PLANE_W + 2)'(packed_sample[COUNT_W-1:0]);
    shift             = (PLANE_W + 2)'(roi ? masks.shift_roi : masks.shift_bg);
    sample            = '0;
    sample.valid      = 1'b1;
    sample.sig_before = low ? (count != '0) : (count >= shift + (PLANE_W + 2)'(2));
    sample.bit_now    = !low && (count == shift + 1'b1);
    sample.sign       = packed_sample[COUNT_W+1];
    return sample;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Bypass codes the significance and refinement passes raw below the four
  // most significant coded planes.
  function automatic logic pass_is_raw(input hd_pass_e kind, input logic [STYLE_W-1:0] style,
                                       input logic [PLANE_W-1:0] plane,
                                       input logic [PLANE_W-1:0] top);
    return style[STYLE_BYPASS] && (kind != PASS_CLEAN) && ({1'b0, plane} + 7'd4 < {1'b0, top});
  endfunction

  // segment ends, T.800 D.6 with bypass
  function automatic logic pass_ends_segment(input hd_pass_e kind, input logic [STYLE_W-1:0] style,
                                             input logic [PLANE_W-1:0] plane,
                                             input logic [PLANE_W-1:0] top);
    logic term;
    term = style[STYLE_TERMALL] || (kind == PASS_CLEAN && plane == '0);
    if (style[STYLE_BYPASS]) begin
      if (kind == PASS_CLEAN && {1'b0, plane} + 7'd4 == {1'b0, top}) term = 1'b1;
      if (kind != PASS_SIG && {1'b0, plane} + 7'd4 < {1'b0, top}) term = 1'b1;
    end
    return term;
  endfunction

  // pass index within the block, the top plane having its cleanup pass only
  function automatic logic [PASS_W-1:0] pass_number(
      input hd_pass_e kind, input logic [PLANE_W-1:0] plane, input logic [PLANE_W-1:0] top);
    logic [PASS_W-1:0] planes_done;
    planes_done = PASS_W'(top) - PASS_W'(1) - PASS_W'(plane);
    if (planes_done == '0) return '0;
    return (planes_done << 1) + planes_done - PASS_W'(2) + PASS_W'(kind);
  endfunction

  // A pass ahead is beyond a position of the plane here
  // The active flag is not needed here, because plane numbers order the passes.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic lead_past(input hd_bpc_progress_t lead, input logic [PLANE_W-1:0] here,
                                     input logic [7:0] need_stripe, input logic [7:0] need_column);
    if (lead.plane < here) return 1'b1;
    if (lead.plane != here) return 1'b0;
    if (lead.scanned) return 1'b1;
    if (lead.stripe > need_stripe) return 1'b1;
    return (lead.stripe == need_stripe) && (lead.column >= need_column);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // end of a group, clipped to the block width
  function automatic logic [7:0] group_end(input logic [7:0] index, input logic [6:0] width);
    logic [9:0] column;
    column = {index, 2'b00} + 10'd4;
    return (column > 10'(width)) ? 8'(width) : column[7:0];
  endfunction

  function automatic logic [1:0] first_of(input logic [3:0] needed);
    logic [1:0] index;
    index = '0;
    for (int j = 3; j >= 0; j--) begin
      if (needed[j]) index = 2'(j);
    end
    return index;
  endfunction

  // Zero coding label, T.800 Table D.1
  function automatic logic [CX_W-1:0] zc_label(input logic [1:0] horizontal,
                                               input logic [1:0] vertical,
                                               input logic [2:0] diagonal, input hd_band_e band);
    logic [1:0] h;
    logic [1:0] v;
    logic [2:0] hv;
    h  = (band == BAND_HL) ? vertical : horizontal;
    v  = (band == BAND_HL) ? horizontal : vertical;
    hv = 3'(h) + 3'(v);
    if (band == BAND_HH) begin
      if (diagonal >= 3'd3) return CX_W'(8);
      if (diagonal == 3'd2) return (hv != 0) ? CX_W'(7) : CX_W'(6);
      if (diagonal == 3'd1) return (hv >= 3'd2) ? CX_W'(5) : (hv == 3'd1) ? CX_W'(4) : CX_W'(3);
      return (hv >= 3'd2) ? CX_W'(2) : (hv == 3'd1) ? CX_W'(1) : CX_W'(0);
    end
    if (h == 2'd2) return CX_W'(8);
    if (h == 2'd1) return (v != 0) ? CX_W'(7) : (diagonal != 0) ? CX_W'(6) : CX_W'(5);
    if (v == 2'd2) return CX_W'(4);
    if (v == 2'd1) return CX_W'(3);
    return (diagonal >= 3'd2) ? CX_W'(2) : (diagonal == 3'd1) ? CX_W'(1) : CX_W'(0);
  endfunction

  // Sign contribution of a neighbour pair, T.800 Table D.2, as {negative, positive}
  function automatic logic [1:0] sign_pair(input logic sig_a, input logic sign_a, input logic sig_b,
                                           input logic sign_b);
    logic signed [2:0] sum;
    sum = 3'sd0;
    if (sig_a) sum = sum + (sign_a ? -3'sd1 : 3'sd1);
    if (sig_b) sum = sum + (sign_b ? -3'sd1 : 3'sd1);
    return {sum < 0, sum > 0};
  endfunction

  // Sign label and prediction bit, T.800 Table D.3, returned as {xor, label}
  function automatic logic [CX_W:0] sc_label(input logic [1:0] horizontal,
                                             input logic [1:0] vertical);
    logic [CX_W-1:0] label;
    logic            flip;
    if (horizontal == 2'b00) begin
      label = CX_SIGN_BASE + ((vertical == 2'b00) ? CX_W'(0) : CX_W'(1));
      flip  = vertical[1];
    end else begin
      label = CX_SIGN_BASE + ((vertical == 2'b00) ? CX_W'(3) :
                              (vertical == horizontal) ? CX_W'(4) : CX_W'(2));
      flip = horizontal[1];
    end
    return {flip, label};
  endfunction

endpackage
