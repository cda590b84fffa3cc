// =============================================================================
// hd_model_mq.sv
// MQ arithmetic coder with segment bookkeeping
// =============================================================================

class hd_model_mq;

  int unsigned  a;
  int unsigned  c;
  int           ct;
  int           index        [CONTEXTS];
  bit           mps          [CONTEXTS];

  // Raw segment of a bypass pass
  byte unsigned raw_seg      [       $];
  int unsigned  raw_value;
  int           raw_free;
  int           raw_capacity;

  // Bytes of the open segment. Entry 0 stands for the byte before the
  // segment, so the last entry is always the byte B that can take a carry.
  byte unsigned seg          [       $];

  // Terminations in which a carry turned byte B into a stuffed 0xFF, counted
  // for the testbench's corner search
  static int    carry_stuffed_flushes;
  static int    final_ff_drops;
  bit           flushing;

  // Most shifts of one renormalization since the count was cleared
  int           longest_shift;

  function new();
    hd_model_tables::build();
    reset_contexts();
    init_segment();
  endfunction

  // ---------------------------------------------------------------------------
  // Initial states
  // ---------------------------------------------------------------------------

  function void reset_contexts();
    foreach (index[i]) begin
      index[i] = 0;
      mps[i]   = 0;
    end
    index[CX_ZC]  = 4;
    index[CX_RL]  = 3;
    index[CX_UNI] = 46;
  endfunction

  function void init_segment();
    a  = 'h8000;
    c  = 0;
    ct = 12;
    seg.delete();
    seg.push_back(8'h00);
  endfunction

  // Code bytes of the open segment that precede B
  function int bytes_before_b();
    return (seg.size() > 1) ? seg.size() - 2 : 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Coding
  // ---------------------------------------------------------------------------

  function void encode(int cx, bit d);
    int unsigned q;
    int          state;
    state = index[cx];
    q = hd_model_tables::qe[state];
    a = a - q;
    if (d == mps[cx]) begin
      if ((a & 'h8000) == 0) begin
        if (a < q) a = q;
        else c = c + q;
        index[cx] = hd_model_tables::nmps[state];
        renormalize();
      end else begin
        c = c + q;
      end
    end else begin
      if (a < q) c = c + q;
      else a = q;
      if (hd_model_tables::switch_mps[state]) mps[cx] = !mps[cx];
      index[cx] = hd_model_tables::nlps[state];
      renormalize();
    end
  endfunction

  function void renormalize();
    int shifts;
    shifts = 0;
    do begin
      a = a << 1;
      c = c << 1;
      ct--;
      shifts++;
      if (ct == 0) byte_out();
    end while ((a & 'h8000) == 0);
    if (shifts > longest_shift) longest_shift = shifts;
  endfunction

  function void byte_out();
    int last;
    last = seg.size() - 1;
    if (seg[last] == 8'hFF) begin
      seg.push_back(8'(c >> 20));
      c  = c & 'hFFFFF;
      ct = 7;
    end else if (c < 'h8000000) begin
      seg.push_back(8'(c >> 19));
      c  = c & 'h7FFFF;
      ct = 8;
    end else begin
      seg[last] = seg[last] + 8'd1;
      if (seg[last] == 8'hFF) begin
        if (flushing) carry_stuffed_flushes++;
        c = c & 'h7FFFFFF;
        seg.push_back(8'(c >> 20));
        c  = c & 'hFFFFF;
        ct = 7;
      end else begin
        seg.push_back(8'(c >> 19));
        c  = c & 'h7FFFF;
        ct = 8;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Termination
  // ---------------------------------------------------------------------------

  // FLUSH of C.2.9, appending the kept bytes of the segment
  function void flush(ref byte unsigned out[$]);
    int unsigned temp;
    int          length;
    temp = c + a;
    c = c | 'hFFFF;
    if (c >= temp) c = c - 'h8000;
    flushing = 1;
    c = c << ct;
    byte_out();
    c = c << ct;
    byte_out();
    flushing = 0;
    length = seg.size() - 1;
    if (seg[length] == 8'hFF) begin
      length--;
      final_ff_drops++;
    end
    for (int i = 1; i <= length; i++) out.push_back(seg[i]);
  endfunction

  // Predictable termination of D.4.2. The byte left in B at the end is not
  // part of the segment, whether it is 0xFF or the byte pushed out last.
  function void flush_predictable(ref byte unsigned out[$]);
    int k;
    k = 11 - ct + 1;
    flushing = 1;
    while (k > 0) begin
      c  = c << ct;
      ct = 0;
      byte_out();
      k = k - ct;
    end
    if (seg[seg.size()-1] != 8'hFF) byte_out();
    flushing = 0;
    for (int i = 1; i <= seg.size() - 2; i++) out.push_back(seg[i]);
  endfunction

  // ---------------------------------------------------------------------------
  // Raw segments
  // ---------------------------------------------------------------------------

  function void raw_init();
    raw_seg.delete();
    raw_value = 0;
    raw_free = 8;
    raw_capacity = 8;
  endfunction

  // A byte after 0xFF holds seven bits, its top bit is the stuffed zero
  function void raw_put(bit d);
    raw_free--;
    raw_value = raw_value | (int'(d) << raw_free);
    if (raw_free == 0) begin
      raw_seg.push_back(8'(raw_value));
      raw_capacity = (raw_value == 'hFF) ? 7 : 8;
      raw_free = raw_capacity;
      raw_value = 0;
    end
  endfunction

  // Bytes that hold a bit of the segment so far
  function int raw_bytes();
    return raw_seg.size() + ((raw_free < raw_capacity) ? 1 : 0);
  endfunction

  // Completed bytes of the segment, a completed 0xFF included
  function int raw_complete();
    return raw_seg.size();
  endfunction

  // The segment so far ends on a completed 0xFF with no bit after it
  function bit raw_ends_on_ff();
    return raw_seg.size() > 0 && raw_seg[raw_seg.size()-1] == 8'hFF && raw_free == raw_capacity;
  endfunction

  // Pads the last byte with 0101 from its highest free bit, then drops a
  // final 0xFF as the MQ flush does. Predictable termination pads the same
  // way, so the flag is kept only for existing callers.
  function void raw_flush(ref byte unsigned out[$], input bit predictable);
    bit pad;
    int length;
    if (raw_free < raw_capacity) begin
      pad = 0;
      while (raw_free > 0) begin
        raw_free--;
        raw_value = raw_value | (int'(pad) << raw_free);
        pad = !pad;
      end
      raw_seg.push_back(8'(raw_value));
    end
    length = raw_seg.size();
    if (length > 0 && raw_seg[length-1] == 8'hFF) begin
      length--;
      final_ff_drops++;
    end
    for (int i = 0; i < length; i++) out.push_back(raw_seg[i]);
  endfunction

endclass
