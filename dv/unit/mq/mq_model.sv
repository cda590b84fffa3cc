// =============================================================================
// mq_model.sv
// Reference MQ encoder and pass-length rule
// =============================================================================

class mq_model;

  // ---------------------------------------------------------------------------
  // T.800 Table C.2
  // ---------------------------------------------------------------------------

  // verilog_format: off
  static int unsigned qe_table[47] = '{
      'h5601, 'h3401, 'h1801, 'h0ac1, 'h0521, 'h0221, 'h5601, 'h5401, 'h4801, 'h3801,
      'h3001, 'h2401, 'h1c01, 'h1601, 'h5601, 'h5401, 'h5101, 'h4801, 'h3801, 'h3401,
      'h3001, 'h2801, 'h2401, 'h2201, 'h1c01, 'h1801, 'h1601, 'h1401, 'h1201, 'h1101,
      'h0ac1, 'h09c1, 'h08a1, 'h0521, 'h0441, 'h02a1, 'h0221, 'h0141, 'h0111, 'h0085,
      'h0049, 'h0025, 'h0015, 'h0009, 'h0005, 'h0001, 'h5601
  };

  static int nmps_table[47] = '{
       1,  2,  3,  4,  5, 38,  7,  8,  9, 10, 11, 12, 13, 29, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24,
      25, 26, 27, 28, 29, 30, 31, 32, 33, 34, 35, 36, 37, 38, 39, 40, 41, 42, 43, 44, 45, 45, 46
  };

  static int nlps_table[47] = '{
       1,  6,  9, 12, 29, 33,  6, 14, 14, 14, 17, 18, 20, 21, 14, 14, 15, 16, 17, 18, 19, 19, 20, 21,
      22, 23, 24, 25, 26, 27, 28, 29, 30, 31, 32, 33, 34, 35, 36, 37, 38, 39, 40, 41, 42, 43, 46
  };
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Coder state
  // ---------------------------------------------------------------------------

  int unsigned a;
  int unsigned c;
  int ct;
  int unsigned b;
  bit b_code;
  int state[19];
  bit mps[19];
  bit in_flush;

  // raw packer
  bit seg_raw;
  int unsigned raw_c;
  int raw_ct;
  bit raw_hold;

  // predictable termination
  bit pterm;

  // area stop
  int area;
  bit stopped;
  int kept;
  int passes_seen;
  bit snap_valid;
  bit snap_term;
  int snap_pass;
  int snap_count;
  int unsigned snap_a;
  int unsigned snap_c;
  int snap_ct;
  int unsigned snap_b;
  bit snap_b_code;
  bit snap_raw;
  int unsigned snap_raw_c;
  int snap_raw_ct;
  bit snap_raw_hold;

  // results of one block
  byte unsigned bytes[$];
  int pass_count[$];
  bit pass_term[$];
  int lengths[$];
  bit carry_ff_term;
  bit raw_ff_end;
  int longest_shift;

  function new(int code_area = 1 << 23, bit predictable = 0);
    reset_contexts();
    start_segment();
    seg_raw       = 0;
    carry_ff_term = 0;
    raw_ff_end    = 0;
    longest_shift = 0;
    in_flush      = 0;
    area          = code_area;
    pterm         = predictable;
    stopped       = 0;
    kept          = 0;
    passes_seen   = 0;
    snap_valid    = 0;
  endfunction

  function void reset_contexts();
    foreach (state[i]) begin
      state[i] = 0;
      mps[i]   = 0;
    end
    state[0]  = 4;
    state[17] = 3;
    state[18] = 46;
  endfunction

  function void start_segment();
    a        = 'h8000;
    c        = 0;
    ct       = 12;
    b        = 0;
    b_code   = 0;
    raw_c    = 0;
    raw_ct   = 8;
    raw_hold = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Encoder procedures
  // ---------------------------------------------------------------------------

  function void put_byte();
    if (b_code) begin
      bytes.push_back(byte'(b));
    end
    b_code = 1;
  endfunction

  function void byte_out();
    if (b == 'hff) begin
      put_byte();
      b  = c >> 20;
      c  = c & 'hfffff;
      ct = 7;
    end else if (c < 'h8000000) begin
      put_byte();
      b  = c >> 19;
      c  = c & 'h7ffff;
      ct = 8;
    end else begin
      b = b + 1;
      if (b == 'hff) begin
        if (in_flush) begin
          carry_ff_term = 1;
        end
        c = c & 'h7ffffff;
        put_byte();
        b  = c >> 20;
        c  = c & 'hfffff;
        ct = 7;
      end else begin
        put_byte();
        b  = (c >> 19) & 'hff;
        c  = c & 'h7ffff;
        ct = 8;
      end
    end
  endfunction

  function void renorm();
    int shifts = 0;
    do begin
      a = (a << 1) & 'hffff;
      c = c << 1;
      ct--;
      shifts++;
      if (ct == 0) begin
        byte_out();
      end
    end while ((a & 'h8000) == 0);
    if (shifts > longest_shift) begin
      longest_shift = shifts;
    end
  endfunction

  function void encode(int cx, bit d);
    if (!stopped) begin
      encode_symbol(cx, d);
      check_area();
    end
  endfunction

  function void encode_symbol(int cx, bit d);
    int unsigned qe = qe_table[state[cx]];
    a = a - qe;
    if (d == mps[cx]) begin
      if ((a & 'h8000) == 0) begin
        if (a < qe) begin
          a = qe;
        end else begin
          c = c + qe;
        end
        state[cx] = nmps_table[state[cx]];
        renorm();
      end else begin
        c = c + qe;
      end
    end else begin
      if (a < qe) begin
        c = c + qe;
      end else begin
        a = qe;
      end
      if (state[cx] == 0 || state[cx] == 6 || state[cx] == 14) begin
        mps[cx] = !mps[cx];
      end
      state[cx] = nlps_table[state[cx]];
      renorm();
    end
  endfunction

  function void flush_segment();
    int unsigned temp_c;
    in_flush = 1;
    temp_c   = c + a;
    c        = c | 'hffff;
    if (c >= temp_c) begin
      c = c - 'h8000;
    end
    c = c << ct;
    byte_out();
    c = c << ct;
    byte_out();
    if (b != 'hff && b_code) begin
      bytes.push_back(byte'(b));
    end
    in_flush = 0;
  endfunction

  // Predictable termination: move out 12 - CT more bits of C, then keep the
  // buffered byte unless it is 0xFF
  function void tail_segment();
    int k = 12 - ct;
    in_flush = 1;
    while (k > 0) begin
      c  = c << ct;
      ct = 0;
      byte_out();
      k = k - ct;
    end
    if (b != 'hff && b_code) begin
      bytes.push_back(byte'(b));
    end
    in_flush = 0;
  endfunction

  function void end_segment();
    if (seg_raw) begin
      flush_raw();
    end else if (pterm) begin
      tail_segment();
    end else begin
      flush_segment();
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Raw packer
  // ---------------------------------------------------------------------------

  // Bits go in from the top of each byte, and a byte after 0xFF holds seven
  function void encode_raw(bit d);
    if (stopped) begin
      return;
    end
    if (raw_hold) begin
      bytes.push_back(8'hff);
      raw_hold = 0;
    end
    raw_ct--;
    raw_c = raw_c | (int'(d) << raw_ct);
    if (raw_ct == 0) begin
      if (raw_c == 'hff) begin
        raw_hold = 1;
        raw_ct   = 7;
      end else begin
        bytes.push_back(byte'(raw_c));
        raw_ct = 8;
      end
      raw_c = 0;
    end
    check_area();
  endfunction

  // A trailing 0xFF is dropped and a partial byte is padded with 0101...,
  // with or without predictable termination
  function void flush_raw();
    if (!raw_hold && raw_ct != 8) begin
      int unsigned pad = 0;
      for (int k = 0; k < raw_ct; k++) begin
        if (k % 2 == 1) begin
          pad = pad | (1 << (raw_ct - 1 - k));
        end
      end
      bytes.push_back(byte'(raw_c | pad));
    end
    raw_hold = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Area stop
  // ---------------------------------------------------------------------------

  function void take_snapshot(bit term);
    snap_valid    = 1;
    snap_term     = term;
    snap_pass     = passes_seen - 1;
    snap_count    = bytes.size();
    snap_a        = a;
    snap_c        = c;
    snap_ct       = ct;
    snap_b        = b;
    snap_b_code   = b_code;
    snap_raw      = seg_raw;
    snap_raw_c    = raw_c;
    snap_raw_ct   = raw_ct;
    snap_raw_hold = raw_hold;
  endfunction

  function void check_area();
    if (!stopped && bytes.size() > area) begin
      stop_block();
    end
  endfunction

  // Roll back to the last pass end that fits and terminate there
  function void stop_block();
    stopped = 1;
    if (!snap_valid) begin
      bytes.delete();
      kept = 0;
    end else begin
      while (bytes.size() > snap_count) begin
        void'(bytes.pop_back());
      end
      kept = snap_pass + 1;
      if (!snap_term) begin
        a        = snap_a;
        c        = snap_c;
        ct       = snap_ct;
        b        = snap_b;
        b_code   = snap_b_code;
        seg_raw  = snap_raw;
        raw_c    = snap_raw_c;
        raw_ct   = snap_raw_ct;
        raw_hold = snap_raw_hold;
        end_segment();
        pass_count[snap_pass] = bytes.size();
        pass_term[snap_pass]  = 1;
      end
    end
    while (pass_count.size() > kept) begin
      void'(pass_count.pop_back());
      void'(pass_term.pop_back());
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Pass and block boundaries
  // ---------------------------------------------------------------------------

  // N_p of a pass end, with a held raw 0xFF counted as completed
  function int completed_bytes();
    return bytes.size() + ((seg_raw && raw_hold) ? 1 : 0);
  endfunction

  function void pass_end(bit term, bit reset, bit raw_next = 0);
    passes_seen++;
    if (stopped) begin
      return;
    end
    if (seg_raw && raw_hold) begin
      raw_ff_end = 1;
    end
    if (term) begin
      end_segment();
      pass_count.push_back(bytes.size());
      pass_term.push_back(1);
      check_area();
      if (!stopped) begin
        start_segment();
        seg_raw = raw_next;
        take_snapshot(1);
      end
    end else if (completed_bytes() + 3 > area) begin
      pass_count.push_back(completed_bytes());
      pass_term.push_back(0);
      stop_block();
    end else begin
      pass_count.push_back(completed_bytes());
      pass_term.push_back(0);
      take_snapshot(0);
    end
    if (reset) begin
      reset_contexts();
    end
  endfunction

  // Truncation lengths by the four-step rule
  function void block_end();
    int previous = 0;
    if (!stopped) begin
      kept = pass_count.size();
    end
    lengths.delete();
    for (int p = 0; p < pass_count.size(); p++) begin
      int length;
      if (pass_term[p]) begin
        length = pass_count[p];
      end else begin
        int seg_end = -1;
        for (int q = p + 1; q < pass_count.size(); q++) begin
          if (pass_term[q]) begin
            seg_end = pass_count[q];
            break;
          end
        end
        length = pass_count[p] + 3;
        if (seg_end < length) begin
          length = seg_end;
        end
        if (length > 1 && bytes[length-1] == 8'hff) begin
          length--;
        end
        if (length < previous) begin
          length = previous;
        end
      end
      lengths.push_back(length);
      previous = length;
    end
  endfunction

endclass
