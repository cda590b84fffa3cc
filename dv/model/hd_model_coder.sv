// =============================================================================
// hd_model_coder.sv
// Bit-plane coder, pass lengths, distortion and hull
// =============================================================================

class hd_model_coder;

  localparam byte FlagSig = 8'h01;
  localparam byte FlagNeg = 8'h02;
  localparam byte FlagVisit = 8'h04;
  localparam byte FlagRefined = 8'h08;

  hd_model_mq    mq;
  hd_model_block blk;
  bit            record;

  // Per-sample state on a grid with a one-sample border
  int            stride;
  byte unsigned  flags     [];
  int unsigned   mag       [];
  bit            roi       [];

  // Zero-coding labels by orientation, h, v and d
  int            zc_lut    [4 ] [3][3][5];

  // Pass bookkeeping
  bit            vcausal;
  int            shift;
  int            pass_sum;
  int            seg_start;
  int            pending   [$ ];
  int            before_b  [];
  int            fit_length[];
  bit            raw;

  // Raw passes that end on a completed 0xFF, and terminations whose carry
  // made byte B a stuffed 0xFF, in the last coding of a block. Testbenches
  // search for corner cases with them.
  int            raw_ff_ends;
  int            carry_ff_flushes;

  // Cleanup runs broken by a one, by row, counted for the cover points
  static int     run_breaks[4];

  function new();
    mq = new();
    build_zc();
  endfunction

  // ---------------------------------------------------------------------------
  // Context tables
  // ---------------------------------------------------------------------------

  function void build_zc();
    int hh;
    int vv;
    for (int band = 0; band < 4; band++)
    for (int h = 0; h < 3; h++)
    for (int v = 0; v < 3; v++)
    for (int d = 0; d < 5; d++) begin
      if (band == 3) begin
        if (d >= 3) zc_lut[band][h][v][d] = 8;
        else if (d == 2) zc_lut[band][h][v][d] = (h + v >= 1) ? 7 : 6;
        else if (d == 1) zc_lut[band][h][v][d] = (h + v >= 2) ? 5 : (h + v == 1) ? 4 : 3;
        else zc_lut[band][h][v][d] = (h + v >= 2) ? 2 : (h + v == 1) ? 1 : 0;
      end else begin
        // HL sees its neighbours transposed, and LL is coded as LH
        hh = (band == 1) ? v : h;
        vv = (band == 1) ? h : v;
        if (hh == 2) zc_lut[band][h][v][d] = 8;
        else if (hh == 1) zc_lut[band][h][v][d] = (vv >= 1) ? 7 : (d >= 1) ? 6 : 5;
        else if (vv == 2) zc_lut[band][h][v][d] = 4;
        else if (vv == 1) zc_lut[band][h][v][d] = 3;
        else zc_lut[band][h][v][d] = (d >= 2) ? 2 : (d == 1) ? 1 : 0;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Neighbourhood
  // ---------------------------------------------------------------------------

  function automatic int sig_at(int pos);
    return int'(flags[pos] & FlagSig);
  endfunction

  function automatic bit below_hidden(int y);
    return vcausal && ((y & 3) == 3);
  endfunction

  function automatic int zc_context(int pos, int y);
    int h;
    int v;
    int d;
    h = sig_at(pos - 1) + sig_at(pos + 1);
    v = sig_at(pos - stride);
    d = sig_at(pos - stride - 1) + sig_at(pos - stride + 1);
    if (!below_hidden(y)) begin
      v += sig_at(pos + stride);
      d += sig_at(pos + stride - 1) + sig_at(pos + stride + 1);
    end
    return zc_lut[blk.band][h][v][d];
  endfunction

  function automatic int contribution(int pos);
    if ((flags[pos] & FlagSig) == 0) return 0;
    return ((flags[pos] & FlagNeg) != 0) ? -1 : 1;
  endfunction

  function automatic void sign_context(int pos, int y, output int cx, output bit flip);
    int h;
    int v;
    h = contribution(pos - 1) + contribution(pos + 1);
    v = contribution(pos - stride);
    if (!below_hidden(y)) v += contribution(pos + stride);
    h = (h > 1) ? 1 : (h < -1) ? -1 : h;
    v = (v > 1) ? 1 : (v < -1) ? -1 : v;
    flip = (h < 0) || (h == 0 && v < 0);
    if (h == 0) cx = (v == 0) ? CX_SC : CX_SC + 1;
    else cx = (v == 0) ? CX_SC + 3 : (v == h) ? CX_SC + 4 : CX_SC + 2;
  endfunction

  // Refinement context: first refinement by neighbour activity, then 16
  function automatic int mr_context(int pos, int y);
    int n;
    if ((flags[pos] & FlagRefined) != 0) return CX_MR + 2;
    n = sig_at(pos - 1) + sig_at(pos + 1) + sig_at(pos - stride) + sig_at(pos - stride - 1) +
        sig_at(pos - stride + 1);
    if (!below_hidden(y))
      n += sig_at(pos + stride) + sig_at(pos + stride - 1) + sig_at(pos + stride + 1);
    return (n == 0) ? CX_MR : CX_MR + 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Bits and distortion
  // ---------------------------------------------------------------------------

  function automatic bit bit_at(int pos, int plane);
    if (roi[pos]) return (plane >= shift) ? mag[pos][plane-shift] : 1'b0;
    return (plane < MAG_W) ? mag[pos][plane] : 1'b0;
  endfunction

  function automatic void add_significance(int pos, int plane);
    longint unsigned m;
    int              q;
    if (roi[pos] && plane < shift) return;
    q = (plane >= shift) ? plane - shift : plane;
    m = longint'(mag[pos]);
    pass_sum += hd_model_tables::ts[((m*32)>>q)&31];
  endfunction

  function automatic void add_refinement(int pos, int plane);
    longint unsigned m;
    int              q;
    if (roi[pos] && plane < shift) return;
    q = (plane >= shift) ? plane - shift : plane;
    m = longint'(mag[pos]);
    pass_sum += hd_model_tables::tr[((m*16)>>q)&31];
  endfunction

  // ---------------------------------------------------------------------------
  // Symbols
  // ---------------------------------------------------------------------------

  // A raw pass sends its decisions as bits and records them without context
  function automatic void emit(int cx, bit d);
    sym_t sym;
    if (raw) mq.raw_put(d);
    else mq.encode(cx, d);
    if (record) begin
      sym = '{
          op: raw ? SYM_RAW : SYM_CX,
          cx: raw ? 0 : cx,
          d: d,
          term: 0,
          reset: 0,
          raw_next: 0
      };
      blk.syms.push_back(sym);
    end
  endfunction

  function automatic void code_sign(int pos, int y);
    int cx;
    bit flip;
    bit negative;
    sign_context(pos, y, cx, flip);
    negative = (flags[pos] & FlagNeg) != 0;
    emit(cx, raw ? negative : negative ^ flip);
  endfunction

  // ---------------------------------------------------------------------------
  // Passes
  // ---------------------------------------------------------------------------

  function automatic void significance_pass(int plane);
    int pos;
    for (int y0 = 0; y0 < blk.height; y0 += 4)
    for (int x = 0; x < blk.width; x++)
    for (int y = y0; y < y0 + 4 && y < blk.height; y++) begin
      pos = (y + 1) * stride + x + 1;
      if ((flags[pos] & FlagSig) == 0 && zc_context(pos, y) != 0) begin
        emit(zc_context(pos, y), bit_at(pos, plane));
        flags[pos] |= FlagVisit;
        if (bit_at(pos, plane)) begin
          code_sign(pos, y);
          flags[pos] |= FlagSig;
          add_significance(pos, plane);
        end
      end
    end
  endfunction

  function automatic void refinement_pass(int plane);
    int pos;
    for (int y0 = 0; y0 < blk.height; y0 += 4)
    for (int x = 0; x < blk.width; x++)
    for (int y = y0; y < y0 + 4 && y < blk.height; y++) begin
      pos = (y + 1) * stride + x + 1;
      if ((flags[pos] & (FlagSig | FlagVisit)) == FlagSig) begin
        emit(mr_context(pos, y), bit_at(pos, plane));
        add_refinement(pos, plane);
        flags[pos] |= FlagRefined;
      end
    end
  endfunction

  function automatic void cleanup_pass(int plane);
    int pos;
    int first;
    bit run;
    for (int y0 = 0; y0 < blk.height; y0 += 4)
    for (int x = 0; x < blk.width; x++) begin
      first = y0;

      // run mode on a full column of four uncoded samples with no neighbours
      run   = (y0 + 4 <= blk.height);
      for (int y = y0; run && y < y0 + 4; y++) begin
        pos = (y + 1) * stride + x + 1;
        if ((flags[pos] & (FlagSig | FlagVisit)) != 0 || zc_context(pos, y) != 0) run = 0;
      end
      if (run) begin
        first = y0 + 4;
        for (int y = y0; y < y0 + 4; y++) begin
          if (bit_at((y + 1) * stride + x + 1, plane)) begin
            first = y;
            break;
          end
        end
        emit(CX_RL, first < y0 + 4);
        if (first < y0 + 4) begin
          run_breaks[first-y0]++;
          emit(CX_UNI, ((first - y0) >> 1) & 1);
          emit(CX_UNI, (first - y0) & 1);
          pos = (first + 1) * stride + x + 1;
          code_sign(pos, first);
          flags[pos] |= FlagSig;
          add_significance(pos, plane);
          first++;
        end
      end

      for (int y = first; y < y0 + 4 && y < blk.height; y++) begin
        pos = (y + 1) * stride + x + 1;
        if ((flags[pos] & (FlagSig | FlagVisit)) == 0) begin
          emit(zc_context(pos, y), bit_at(pos, plane));
          if (bit_at(pos, plane)) begin
            code_sign(pos, y);
            flags[pos] |= FlagSig;
            add_significance(pos, plane);
          end
        end
      end
    end

    // visited marks clear after each plane
    foreach (flags[i]) flags[i] &= ~FlagVisit;
  endfunction

  // ---------------------------------------------------------------------------
  // Pass end, termination and lengths
  // ---------------------------------------------------------------------------

  // Raw passes are the significance and refinement passes from pass 10 on
  function automatic bit raw_pass(int pass, hd_pass_e kind);
    return blk.style[STYLE_BYPASS] && pass >= 10 && kind != PASS_CLEAN;
  endfunction

  function automatic hd_pass_e kind_after(hd_pass_e kind);
    return (kind == PASS_SIG) ? PASS_REF : (kind == PASS_REF) ? PASS_CLEAN : PASS_SIG;
  endfunction

  function automatic void end_pass(int pass, int plane, bit last, hd_pass_e kind);
    bit   term;
    bit   reset;
    bit   raw_next;
    sym_t sym;

    if (kind == PASS_CLEAN && blk.style[STYLE_SEGSYM]) begin
      emit(CX_UNI, 1);
      emit(CX_UNI, 0);
      emit(CX_UNI, 1);
      emit(CX_UNI, 0);
    end

    // a bypass block ends its MQ segment before each raw pair and the raw
    // segment after each refinement pass
    raw_next = !last && raw_pass(pass + 1, kind_after(kind));
    term = last || blk.style[STYLE_TERMALL] || (raw_next && !raw) ||
           (raw && blk.style[STYLE_BYPASS] && kind == PASS_REF);
    reset = blk.style[STYLE_RESET];
    blk.pass_sums[pass] = pass_sum;
    blk.plane_q[pass] = (plane >= shift) ? plane - shift : plane;
    if (record) begin
      sym = '{op: SYM_PASS_END, cx: 0, d: 0, term: term, reset: reset, raw_next: raw_next};
      blk.syms.push_back(sym);
    end
    close_pass(pass, term, raw_next, reset, last);
    pass_sum = 0;
  endfunction

  // MQ and raw side of a pass end: N_p, termination and settled lengths
  function automatic void close_pass(int pass, bit term, bit raw_next, bit reset, bit last);
    int total;
    blk.term[pass] = term;
    if (raw && mq.raw_ends_on_ff()) raw_ff_ends++;
    if (!term) begin
      before_b[pass]   = seg_start + (raw ? mq.raw_complete() : mq.bytes_before_b());
      fit_length[pass] = before_b[pass] + 3;
      pending.push_back(pass);
    end else begin
      if (raw) mq.raw_flush(blk.data, blk.style[STYLE_PTERM]);
      else if (blk.style[STYLE_PTERM]) mq.flush_predictable(blk.data);
      else mq.flush(blk.data);
      total = blk.data.size();
      while (pending.size() > 0) resolve(pending.pop_front(), total);
      blk.length[pass] = total;
      fit_length[pass] = total;
      seg_start = total;
      if (raw_next) mq.raw_init();
      else if (!last) mq.init_segment();
    end
    if (reset) mq.reset_contexts();
  endfunction

  function automatic void resolve(int pass, int segment_end);
    int length;
    length = min_int(before_b[pass] + 3, segment_end);
    if (length > 1 && blk.data[length-1] == 8'hFF) length--;
    if (pass > 0) length = max_int(length, blk.length[pass-1]);
    blk.length[pass] = length;
  endfunction

  // ---------------------------------------------------------------------------
  // Block
  // ---------------------------------------------------------------------------

  // Codes the block with at most limit passes (a negative limit codes all)
  function void code(hd_model_block target, bit keep_symbols, int limit = -1);
    int   top;
    int   pass;
    int   count;
    int   pos;
    int   flushes_before;
    sym_t sym;

    blk = target;
    record = keep_symbols;
    vcausal = blk.style[STYLE_VCAUSAL];
    shift = blk.roi_shift;
    stride = blk.width + 2;
    flags = new[stride * (blk.height + 2)];
    mag = new[flags.size()];
    roi = new[flags.size()];
    foreach (flags[i]) begin
      flags[i] = 0;
      mag[i]   = 0;
      roi[i]   = 0;
    end
    for (int y = 0; y < blk.height; y++)
    for (int x = 0; x < blk.width; x++) begin
      pos = (y + 1) * stride + x + 1;
      mag[pos] = blk.words[y*blk.width+x][MAG_W-1:0];
      roi[pos] = blk.words[y*blk.width+x][COEF_ROI_BIT];
      if (blk.words[y*blk.width+x][COEF_SIGN_BIT]) flags[pos] = FlagNeg;
    end

    // top plane holding a one
    blk.planes = blk.mb + blk.roi_shift;
    top = -1;
    for (int p = blk.planes - 1; p >= 0 && top < 0; p--)
    for (int i = 0; i < mag.size(); i++)
    if (bit_at(i, p)) begin
      top = p;
      break;
    end
    blk.zero_planes = blk.planes - 1 - top;
    count = (top < 0) ? 0 : 3 * top + 1;
    if (limit >= 0 && limit < count) count = limit;

    blk.passes = count;
    blk.data.delete();
    blk.syms.delete();
    blk.length = new[count];
    blk.term = new[count];
    blk.pass_sums = new[count];
    blk.plane_q = new[count];
    before_b = new[count];
    fit_length = new[count];
    raw = 0;
    pending.delete();
    seg_start = 0;
    pass_sum  = 0;
    raw_ff_ends = 0;
    flushes_before = hd_model_mq::carry_stuffed_flushes;
    mq.reset_contexts();
    mq.init_segment();

    // passes from the top plane down
    pass = 0;
    for (int p = top; p >= 0 && pass < count; p--) begin
      if (p != top) begin
        raw = raw_pass(pass, PASS_SIG);
        significance_pass(p);
        end_pass(pass, p, pass + 1 == count, PASS_SIG);
        pass++;
        if (pass == count) break;
        raw = raw_pass(pass, PASS_REF);
        refinement_pass(p);
        end_pass(pass, p, pass + 1 == count, PASS_REF);
        pass++;
        if (pass == count) break;
      end
      raw = 0;
      cleanup_pass(p);
      end_pass(pass, p, pass + 1 == count, PASS_CLEAN);
      pass++;
    end
    if (record) begin
      sym = '{op: SYM_BLOCK_END, cx: 0, d: 0, term: 0, reset: 0, raw_next: 0};
      blk.syms.push_back(sym);
    end
    carry_ff_flushes = hd_model_mq::carry_stuffed_flushes - flushes_before;

    distortion();
    convex_hull();
  endfunction

  // Codes the block and, past its code-byte area, codes it again up to the
  // last pass that fits. A pass fits by N_p + 3, or by its terminated
  // length where it ends a segment, and every earlier pass must fit too.
  function void code_block(hd_model_block target, bit keep_symbols);
    int count;
    code(target, keep_symbols);
    count = fitting_passes(target);
    if (count == target.passes) return;
    code(target, keep_symbols, count);
    target.area_overflow = 1;
  endfunction

  function automatic int fitting_passes(hd_model_block target);
    int count;
    if (target.code_area == 0) return target.passes;
    count = 0;
    while (count < target.passes && fit_length[count] <= int'(target.code_area)) count++;
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // MQ side of a lane from a symbol stream
  // ---------------------------------------------------------------------------

  // Codes a symbol stream as hd_mq takes it, with at most limit passes. The
  // last kept pass ends a segment, and the symbols after it are not coded.
  // Fills the code bytes, pass count, lengths and segment ends of the block.
  function void code_symbols(hd_model_block target, const ref sym_t syms[$], input int limit = -1);
    int count;
    int pass;
    int flushes_before;
    bit last;

    blk = target;
    record = 0;
    count = 0;
    foreach (syms[i]) if (syms[i].op == SYM_PASS_END) count++;
    if (limit >= 0 && limit < count) count = limit;
    blk.passes = count;
    blk.area_overflow = 0;
    blk.data.delete();
    blk.length = new[count];
    blk.term = new[count];
    before_b = new[count];
    fit_length = new[count];
    raw = 0;
    pending.delete();
    seg_start = 0;
    raw_ff_ends = 0;
    flushes_before = hd_model_mq::carry_stuffed_flushes;
    mq.longest_shift = 0;
    mq.reset_contexts();
    mq.init_segment();

    pass = 0;
    foreach (syms[i]) begin
      if (pass == count) break;
      case (syms[i].op)
        SYM_CX:  mq.encode(syms[i].cx, syms[i].d);
        SYM_RAW: mq.raw_put(syms[i].d);
        SYM_PASS_END: begin
          last = pass + 1 == count;
          close_pass(pass, syms[i].term || last, syms[i].raw_next && !last, syms[i].reset, last);
          raw = syms[i].raw_next;
          pass++;
        end
        default: ;
      endcase
    end
    carry_ff_flushes = hd_model_mq::carry_stuffed_flushes - flushes_before;
  endfunction

  // Symbol stream through the code-byte area of the block, stopped after the
  // last pass that fits as code_block() stops
  function void code_stream(hd_model_block target, const ref sym_t syms[$]);
    int count;
    code_symbols(target, syms);
    count = fitting_passes(target);
    if (count == target.passes) return;
    code_symbols(target, syms, count);
    target.area_overflow = 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Distortion and convex hull
  // ---------------------------------------------------------------------------

  // Cumulative distortion, hull points and slopes of a block whose pass
  // sums, scales and lengths are set, as hd_rdhull forms them
  function void rate_points(hd_model_block target);
    blk = target;
    distortion();
    convex_hull();
  endfunction

  function automatic void distortion();
    logic signed [127:0] total;
    blk.cumulative = new[blk.passes];
    total = 0;
    for (int p = 0; p < blk.passes; p++) begin
      total = total + ((128'(signed'(blk.pass_sums[p]))) <<< (2 * blk.plane_q[p]));
      blk.cumulative[p] = total;
    end
  endfunction

  function automatic int lambda(int j, int k);
    logic signed [127:0] dj;
    int                  lj;
    int                  value;
    dj = (j < 0) ? 0 : blk.cumulative[j];
    lj = (j < 0) ? 0 : blk.length[j];
    if (blk.length[k] == lj) return 65535;
    value = hd_model_tables::log2q8(wide_t'(blk.cumulative[k] - dj)) -
        hd_model_tables::log2q8(wide_t'(blk.length[k] - lj)) - 3328 + blk.log_weight + 16384;
    return (value < 1) ? 1 : (value > 65535) ? 65535 : value;
  endfunction

  function automatic void convex_hull();
    int                  points    [$];
    int                  slopes    [$];
    logic signed [127:0] last_dist;
    int                  value;
    blk.hull  = new[blk.passes];
    blk.slope = new[blk.passes];
    for (int k = 0; k < blk.passes; k++) begin
      blk.hull[k]  = 0;
      blk.slope[k] = 0;
    end
    for (int k = 0; k < blk.passes; k++) begin
      last_dist = (points.size() == 0) ? 0 : blk.cumulative[points[$]];
      if (blk.cumulative[k] <= last_dist) continue;
      value = lambda((points.size() == 0) ? -1 : points[$], k);
      while (points.size() > 0 && value >= slopes[$]) begin
        void'(points.pop_back());
        void'(slopes.pop_back());
        value = lambda((points.size() == 0) ? -1 : points[$], k);
      end
      points.push_back(k);
      slopes.push_back(value);
    end
    foreach (points[i]) begin
      blk.hull[points[i]]  = 1;
      blk.slope[points[i]] = slopes[i];
    end
    blk.hull_points = points.size();
  endfunction

  // ---------------------------------------------------------------------------
  // Symbol stream replay
  // ---------------------------------------------------------------------------

  // Codes a recorded symbol stream again, as hd_mq sees it, and returns its
  // code bytes. The lane testbenches check both halves of a lane with it.
  function void replay(sym_t syms[$], int style, ref byte unsigned out[$]);
    hd_model_mq coder;
    bit         in_raw;
    coder  = new();
    in_raw = 0;
    out.delete();
    foreach (syms[i]) begin
      case (syms[i].op)
        SYM_CX:  coder.encode(syms[i].cx, syms[i].d);
        SYM_RAW: coder.raw_put(syms[i].d);
        SYM_PASS_END: begin
          if (syms[i].term) begin
            if (in_raw) coder.raw_flush(out, style[STYLE_PTERM]);
            else if (style[STYLE_PTERM]) coder.flush_predictable(out);
            else coder.flush(out);
            if (syms[i].raw_next) coder.raw_init();
            else coder.init_segment();
          end
          in_raw = syms[i].raw_next;
          if (syms[i].reset) coder.reset_contexts();
        end
        default: ;
      endcase
    end
  endfunction

endclass
