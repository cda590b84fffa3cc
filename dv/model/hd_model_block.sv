// =============================================================================
// hd_model_block.sv
// One code block, its coded passes and tier-2 state
// =============================================================================

class hd_model_block;

  // ---------------------------------------------------------------------------
  // Placement and parameters
  // ---------------------------------------------------------------------------

  int                   index;
  int                   comp;
  int                   res;
  int                   band;
  int                   nb;
  longint               x0;
  longint               y0;
  int                   width;
  int                   height;
  int                   xcb;
  int                   ycb;
  int                   mb;
  int                   roi_shift;
  int                   style;
  bit                   irreversible;
  int                   log_weight;
  int unsigned          code_area;

  // Coefficient words, row by row with a stride of width
  logic         [ 31:0] words         [];

  // ---------------------------------------------------------------------------
  // Coding results
  // ---------------------------------------------------------------------------

  int                   planes;
  int                   zero_planes;
  int                   passes;
  bit                   area_overflow;
  byte unsigned         data          [$         ];
  int                   length        [];
  bit                   term          [];
  int                   pass_sums     [];
  int                   plane_q       [];
  logic signed  [127:0] cumulative    [];
  bit                   hull          [];
  int                   slope         [];
  int                   hull_points;
  sym_t                 syms          [$         ];

  // ---------------------------------------------------------------------------
  // Tier-2 state
  // ---------------------------------------------------------------------------

  int                   layer_end     [LAYERS_MAX];
  int                   first_layer;
  int                   lblock;
  int                   passes_sent;
  int                   bytes_sent;
  int                   layer_bytes   [LAYERS_MAX];

  function new();
    passes = 0;
    hull_points = 0;
    area_overflow = 0;
  endfunction

  // Final length in bytes
  function int final_length();
    return (passes == 0) ? 0 : length[passes-1];
  endfunction

  // Bytes through layer l, either a pass end or a fill-step end inside a pass
  // A layer that adds no pass keeps the end of the layer before it, because
  // the rest of a split pass can only be sent with a later pass.
  function int contribution_end(int l);
    if (layer_bytes[l] >= 0) return layer_bytes[l];
    if (l > 0 && layer_end[l] == layer_end[l-1]) return contribution_end(l - 1);
    return length_at(layer_end[l]);
  endfunction

  // Pass count that covers the first count bytes
  function int passes_for(int count);
    for (int p = 0; p < passes; p++) if (length[p] >= count) return p + 1;
    return passes;
  endfunction

  // Cumulative length after a pass count
  function int length_at(int count);
    return (count == 0) ? 0 : length[count-1];
  endfunction

  // ---------------------------------------------------------------------------
  // Pass table as stored in the tile slot, little-endian
  // ---------------------------------------------------------------------------

  function void pass_table(ref byte unsigned out[$]);
    logic [127:0] summary;
    logic [ 63:0] entry;
    int           total;
    out.delete();
    summary = '0;
    summary[7:0] = 8'(passes);
    summary[15:8] = 8'(zero_planes);
    summary[16] = area_overflow;
    summary[63:32] = 32'(final_length());
    summary[95:64] = 32'(hull_points);
    summary[127:96] = 32'(index);
    for (int i = 0; i < 16; i++) out.push_back(summary[8*i+:8]);
    for (int p = 0; p < passes; p++) begin
      entry = '0;
      entry[23:0] = 24'(length[p]);
      entry[24] = term[p];
      entry[25] = hull[p];
      entry[47:32] = 16'(slope[p]);
      for (int i = 0; i < 8; i++) out.push_back(entry[8*i+:8]);
    end
    total = (out.size() + 15) / 16 * 16;
    while (out.size() < total) out.push_back(8'h00);
  endfunction

  // Coefficient words at the slot layout, row stride 2^xcb
  function void slot_words(ref logic [31:0] out[]);
    out = new[(1 << xcb) * height];
    foreach (out[i]) out[i] = '0;
    for (int y = 0; y < height; y++)
    for (int x = 0; x < width; x++) out[(y<<xcb)+x] = words[y*width+x];
  endfunction

endclass
