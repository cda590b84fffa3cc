// =============================================================================
// lane_tb_ends.svh
// MQ and raw replay that sorts pass ends on 0xFF
// =============================================================================

class lane_tb_ends extends hd_model_mq;

  // ---------------------------------------------------------------------------
  // Kinds of end
  // ---------------------------------------------------------------------------

  localparam int MqCut = 0;
  localparam int MqOpenB = 1;
  localparam int MqFlush = 2;
  localparam int MqPredictable = 3;
  localparam int RawOpen = 4;
  localparam int RawFlush = 5;
  localparam int RawPredictable = 6;
  localparam int RawCut = 7;
  localparam int Kinds = 8;

  bit found[Kinds];

  static function string name(int kind);
    case (kind)
      MqCut:          return "open MQ pass whose N_p + 3 lands on 0xFF";
      MqOpenB:        return "open MQ pass with 0xFF in byte B";
      MqFlush:        return "FLUSH whose last byte 0xFF is dropped";
      MqPredictable:  return "predictable termination with 0xFF left in byte B";
      RawOpen:        return "open raw pass ending on a completed 0xFF";
      RawFlush:       return "raw segment ending on a completed 0xFF";
      RawPredictable: return "raw segment ending on a completed 0xFF, predictable termination";
      default:        return "open raw pass whose N_p + 3 lands on 0xFF";
    endcase
  endfunction

  // Kinds that need bypass or predictable termination, and kinds that need
  // predictable termination off
  static function bit needs_bypass(int kind);
    return kind >= RawOpen;
  endfunction

  static function bit needs_predictable(int kind);
    return kind == MqPredictable || kind == RawPredictable;
  endfunction

  static function bit bars_predictable(int kind);
    return kind == MqFlush || kind == RawFlush;
  endfunction

  // ---------------------------------------------------------------------------
  // Watched terminations, as the model's flush and predictable flush
  // ---------------------------------------------------------------------------

  function void watched_flush(ref byte unsigned out[$]);
    int unsigned temp;
    int          length;
    temp = c + a;
    c = c | 'hFFFF;
    if (c >= temp) c = c - 'h8000;
    c = c << ct;
    byte_out();
    c = c << ct;
    byte_out();
    length = seg.size() - 1;
    if (seg[length] == 8'hFF) begin
      found[MqFlush] = 1;
      length--;
    end
    for (int i = 1; i <= length; i++) out.push_back(seg[i]);
  endfunction

  function void watched_predictable(ref byte unsigned out[$]);
    int k;
    k = 11 - ct + 1;
    while (k > 0) begin
      c  = c << ct;
      ct = 0;
      byte_out();
      k = k - ct;
    end
    if (seg[seg.size()-1] != 8'hFF) byte_out();
    else found[MqPredictable] = 1;
    for (int i = 1; i <= seg.size() - 2; i++) out.push_back(seg[i]);
  endfunction

  // ---------------------------------------------------------------------------
  // Replay of a block's symbol stream
  // ---------------------------------------------------------------------------

  // Each open pass keeps N_p + 3 and its kind until its segment ends, when
  // the byte its length would end on is known.
  function void replay(sym_t syms[$], bit predictable, ref byte unsigned out[$]);
    bit in_raw;
    int seg_start;
    int open_end [$];
    bit open_raw [$];
    int length;
    int last;
    foreach (found[k]) found[k] = 0;
    in_raw = 0;
    seg_start = 0;
    reset_contexts();
    init_segment();
    out.delete();
    foreach (syms[i]) begin
      case (syms[i].op)
        SYM_CX:  encode(syms[i].cx, syms[i].d);
        SYM_RAW: raw_put(syms[i].d);
        SYM_PASS_END: begin
          if (!syms[i].term && in_raw) begin
            last = raw_seg.size() - 1;
            if (last >= 0 && raw_seg[last] == 8'hFF && raw_free == raw_capacity)
              found[RawOpen] = 1;
            open_end.push_back(seg_start + raw_complete() + 3);
            open_raw.push_back(1);
          end else if (!syms[i].term) begin
            if (seg.size() > 1 && seg[seg.size()-1] == 8'hFF) found[MqOpenB] = 1;
            open_end.push_back(seg_start + bytes_before_b() + 3);
            open_raw.push_back(0);
          end else begin
            if (in_raw) begin
              last = raw_seg.size() - 1;
              if (last >= 0 && raw_seg[last] == 8'hFF && raw_free == raw_capacity)
                found[predictable ? RawPredictable : RawFlush] = 1;
              raw_flush(out, predictable);
            end else if (predictable) begin
              watched_predictable(out);
            end else begin
              watched_flush(out);
            end
            foreach (open_end[j]) begin
              length = (open_end[j] < out.size()) ? open_end[j] : out.size();
              if (length > 1 && out[length-1] == 8'hFF) found[open_raw[j] ? RawCut : MqCut] = 1;
            end
            open_end.delete();
            open_raw.delete();
            seg_start = out.size();
            if (syms[i].raw_next) raw_init();
            else init_segment();
          end
          in_raw = syms[i].raw_next;
          if (syms[i].reset) reset_contexts();
        end
        default: ;
      endcase
    end
  endfunction

endclass
