// =============================================================================
// hd_model.sv
// Job-level encoder model with main-header state
// =============================================================================

class hd_model;

  // ---------------------------------------------------------------------------
  // Build and work-area settings
  // ---------------------------------------------------------------------------

  int                   levels_limit;
  int                   cb_max_log2;
  int unsigned          slot_size;
  bit                   keep_symbols;
  bit                   classify_every;

  hd_model_mem          mem;
  hd_model_coder        coder;

  // ---------------------------------------------------------------------------
  // Main-header state carried across the tiles of an image
  // ---------------------------------------------------------------------------

  bit                   main_valid;
  logic          [31:0] main_siz     [        $];
  byte unsigned         main_tile_cod[        $];
  byte unsigned         main_cod_comp[COMPS_MAX] [$];
  byte unsigned         main_cod0    [        $];
  byte unsigned         main_qcd_comp[COMPS_MAX] [$];
  byte unsigned         main_qcd0    [        $];
  int                   main_rgn     [COMPS_MAX];

  // ---------------------------------------------------------------------------
  // Results of the last job
  // ---------------------------------------------------------------------------

  hd_model_job          job;
  hd_model_tile         tile;
  hd_result_e           result;
  logic          [ 7:0] flags;
  int unsigned          byte_count;
  byte unsigned         out          [        $];
  span_t                spans        [        $];

  function new(hd_model_mem mem_in, int levels_limit_in = LEVELS_MAX_DEF,
               int cb_max_log2_in = CB_MAX_LOG2_DEF);
    hd_model_tables::build();
    mem = mem_in;
    levels_limit = levels_limit_in;
    cb_max_log2 = cb_max_log2_in;
    slot_size = 0;
    keep_symbols = 0;
    classify_every = 0;
    main_valid = 0;
    coder = new();
  endfunction

  // ---------------------------------------------------------------------------
  // One job
  // ---------------------------------------------------------------------------

  function void run_job(logic [31:0] desc[128]);
    hd_refusal_e  reason;
    byte unsigned tile_header[        $];
    int           planes     [COMPS_MAX] [];

    job = new(desc);
    out.delete();
    spans.delete();
    flags = '0;
    byte_count = 0;
    tile = new(job, mem, coder);
    tile.keep_symbols = keep_symbols;
    tile.classify_every = classify_every;

    reason = refusal();
    if (reason != REF_NONE) begin
      result = RES_REFUSED;
      flags  = reason;
      return;
    end

    if (job.first_tile) take_main_header();

    // front stage
    tile.load(planes);
    for (int c = 0; c < job.ncomp; c++) tile.transform(c, planes[c]);
    tile.quantize();
    if (tile.coef_overflow) begin
      result = RES_COEF_OVF;
      if (job.last_tile) main_valid = 0;
      return;
    end

    // coding and rate stages
    tile.code_blocks();
    tile_header_markers(tile_header);
    // A budget holds the SOT and SOD of the first tile-part but none of the
    // COD, COC, QCD, QCC or RGN segments that follow its SOT.
    tile.first_part_header = 14;
    tile.allocate();
    tile.packetize(job.layers);

    // packet stage
    assemble(tile_header);
    result = RES_OK;
    flags[FLAG_MAIN_HEADER] = job.first_tile;
    flags[FLAG_EOC] = job.last_tile;
    flags[FLAG_BUDGET_IMPOSSIBLE] = tile.budget_impossible;
    flags[FLAG_AREA_OVERFLOW] = tile.area_overflow();
    byte_count = out.size();
    if (byte_count > job.out_cap) begin
      result = RES_OUT_FULL;
      byte_count = job.out_cap;
      out = out[0:job.out_cap-1];
    end
    if (job.last_tile) main_valid = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Refusal rules, in table order
  // ---------------------------------------------------------------------------

  function hd_refusal_e refusal();
    hd_model_comp_cfg cfg;
    longint           tiles;
    int               largest;
    if (job.ncomp < 1 || job.ncomp > 4) return REF_COMPONENTS;
    for (int c = 0; c < job.ncomp; c++)
    if (job.comp[c].precision < 1 || job.comp[c].precision > 16) return REF_PRECISION;
    for (int c = 0; c < job.ncomp; c++) if (job.comp[c].levels > levels_limit) return REF_LEVELS;
    for (int c = 0; c < job.ncomp; c++) begin
      cfg = job.comp[c];
      if (cfg.xcb < 2 || cfg.ycb < 2 || cfg.xcb > cb_max_log2 || cfg.ycb > cb_max_log2 ||
          cfg.xcb + cfg.ycb > 12)
        return REF_CBLK_SIZE;
    end
    for (int c = 0; c < job.ncomp; c++)
    if (job.comp[c].guard < 1 || job.comp[c].guard > 7) return REF_GUARD;

    if (job.xsiz <= job.xosiz || job.ysiz <= job.yosiz) return REF_GEOMETRY;
    if (job.xtosiz > job.xosiz || job.ytosiz > job.yosiz) return REF_GEOMETRY;
    if (longint'(job.xosiz) >= longint'(job.xtosiz) + job.xtsiz) return REF_GEOMETRY;
    if (longint'(job.yosiz) >= longint'(job.ytosiz) + job.ytsiz) return REF_GEOMETRY;
    tiles = (longint'(job.xsiz) - job.xtosiz + job.xtsiz - 1) / job.xtsiz;
    if (tiles != job.tiles_x || job.tile_col >= job.tiles_x) return REF_GEOMETRY;
    tiles = (longint'(job.ysiz) - job.ytosiz + job.ytsiz - 1) / job.ytsiz;
    if (tiles != job.tiles_y || job.tile_row >= job.tiles_y) return REF_GEOMETRY;
    if (job.tx1 - job.tx0 > TILE_MAX || job.ty1 - job.ty0 > TILE_MAX) return REF_TILE_SIZE;

    if (job.mct) begin
      if (job.ncomp < 3) return REF_MCT;
      for (int c = 1; c < 3; c++)
      if (job.comp[c].precision != job.comp[0].precision ||
            job.comp[c].is_signed != job.comp[0].is_signed ||
            job.comp[c].irreversible != job.comp[0].irreversible)
        return REF_MCT;
    end
    for (int c = 0; c < job.ncomp; c++)
    for (int r = 1; r <= job.comp[c].levels; r++)
    if (job.comp[c].ppx[r] < 1 || job.comp[c].ppy[r] < 1) return REF_PRECINCT;

    tile.build_geometry();
    if (tile.blocks.size() > BLOCKS_MAX) return REF_BLOCKS;
    tile.build_precincts();
    if (tile.tag_nodes > NODES_MAX) return REF_NODES;
    for (int c = 0; c < job.ncomp; c++)
    foreach (tile.bands[c][k])
    if (tile.bands[c][k].mb > MAG_W || tile.bands[c][k].mb + job.comp[c].roi_shift > PLANES_MAX)
      return REF_PLANES;
    for (int c = 0; c < job.ncomp; c++) begin
      largest = 0;
      foreach (tile.bands[c][k]) largest = max_int(largest, tile.bands[c][k].mb);
      if (job.comp[c].roi_shift > ROI_SHIFT_MAX) return REF_ROI_SHIFT;
      if (job.comp[c].roi_shift != 0 && job.comp[c].roi_shift < largest) return REF_ROI_SHIFT;
    end
    tile.build_layout();
    if (slot_size == 0 || tile.slot_bytes > slot_size) return REF_SLOT_SIZE;
    if (job.tp_split && job.prog == PROG_PCRL) return REF_TILE_PARTS;
    if (!job.first_tile && main_valid && !same_siz()) return REF_SIZ_CHANGE;
    if (!job.first_tile && !main_valid) return REF_NO_MAIN;
    if (job.layers < 1 || job.layers > LAYERS_MAX) return REF_LAYERS;
    largest = 0;
    for (int l = 0; l < job.layers; l++)
    if (job.budget[l] != 0) begin
      if (job.budget[l] < largest) return REF_LAYERS;
      largest = job.budget[l];
    end
    for (int c = 0; c < job.ncomp; c++)
    if (job.comp[c].irreversible)
      for (int b = 0; b < 3 * job.comp[c].levels + 1; b++)
      if (job.comp[c].step_exp[b] > job.comp[c].precision + 16) return REF_STEP;
    return REF_NONE;
  endfunction

  function void siz_values(ref logic [31:0] values[$]);
    values.delete();
    for (int i = 0; i < 8; i++) values.push_back(job.words[i]);
    values.push_back(32'(job.ncomp));
    for (int c = 0; c < job.ncomp; c++)
    values.push_back({job.comp[c].is_signed, 5'(job.comp[c].precision)});
  endfunction

  function bit same_siz();
    logic [31:0] values[$];
    siz_values(values);
    return values == main_siz;
  endfunction

  // ---------------------------------------------------------------------------
  // Marker field values
  // ---------------------------------------------------------------------------

  function void tile_cod_values(ref byte unsigned v[$]);
    v.delete();
    v.push_back(8'h01 | (job.sop ? 8'h02 : 8'h00) | (job.eph ? 8'h04 : 8'h00));
    v.push_back(8'(job.prog));
    v.push_back(8'(job.layers >> 8));
    v.push_back(8'(job.layers));
    v.push_back(8'(job.mct));
  endfunction

  // SPcod or SPcoc of one component
  function void comp_cod_values(int c, ref byte unsigned v[$]);
    hd_model_comp_cfg cfg;
    cfg = job.comp[c];
    v.delete();
    v.push_back(8'(cfg.levels));
    v.push_back(8'(cfg.xcb - 2));
    v.push_back(8'(cfg.ycb - 2));
    v.push_back(8'(cfg.style));
    v.push_back(cfg.irreversible ? 8'h00 : 8'h01);
    for (int r = 0; r <= cfg.levels; r++) v.push_back(8'((cfg.ppy[r] << 4) | cfg.ppx[r]));
  endfunction

  // Sqcd and SPqcd of one component
  function void comp_qcd_values(int c, ref byte unsigned v[$]);
    hd_model_comp_cfg cfg;
    hd_model_band     b;
    cfg = job.comp[c];
    v.delete();
    v.push_back(8'((cfg.guard << 5) | (cfg.irreversible ? 2 : 0)));
    foreach (tile.bands[c][k]) begin
      b = tile.bands[c][k];
      if (!cfg.irreversible) begin
        v.push_back(8'(b.eps << 3));
      end else begin
        v.push_back(8'(((b.eps << 11) | b.mant) >> 8));
        v.push_back(8'((b.eps << 11) | b.mant));
      end
    end
  endfunction

  function void take_main_header();
    byte unsigned v[$];
    siz_values(main_siz);
    tile_cod_values(main_tile_cod);
    for (int c = 0; c < job.ncomp; c++) begin
      comp_cod_values(c, v);
      main_cod_comp[c] = v;
      comp_qcd_values(c, v);
      main_qcd_comp[c] = v;
      main_rgn[c] = job.comp[c].roi_shift;
    end
    main_cod0  = main_cod_comp[0];
    main_qcd0  = main_qcd_comp[0];
    main_valid = 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Marker segments
  // ---------------------------------------------------------------------------

  static function void put16(ref byte unsigned v[$], input int unsigned value);
    v.push_back(8'(value >> 8));
    v.push_back(8'(value));
  endfunction

  static function void put32(ref byte unsigned v[$], input int unsigned value);
    put16(v, value >> 16);
    put16(v, value & 'hFFFF);
  endfunction

  // Marker code, length and body
  static function void segment(ref byte unsigned v[$], input int unsigned code,
                               input byte unsigned body[$]);
    put16(v, code);
    put16(v, body.size() + 2);
    foreach (body[i]) v.push_back(body[i]);
  endfunction

  function void marker_siz(ref byte unsigned v[$]);
    byte unsigned body[$];
    v.delete();
    put16(body, 0);
    for (int i = 0; i < 8; i++) put32(body, job.words[i]);
    put16(body, job.ncomp);
    for (int c = 0; c < job.ncomp; c++) begin
      body.push_back(8'((job.comp[c].is_signed << 7) | (job.comp[c].precision - 1)));
      body.push_back(8'h01);
      body.push_back(8'h01);
    end
    segment(v, 'hFF51, body);
  endfunction

  function void marker_cod(ref byte unsigned v[$]);
    byte unsigned body [$];
    byte unsigned comp0[$];
    v.delete();
    tile_cod_values(body);
    comp_cod_values(0, comp0);
    foreach (comp0[i]) body.push_back(comp0[i]);
    segment(v, 'hFF52, body);
  endfunction

  function void marker_coc(int c, ref byte unsigned v[$]);
    byte unsigned body  [$];
    byte unsigned values[$];
    v.delete();
    body.push_back(8'(c));
    body.push_back(8'h01);
    comp_cod_values(c, values);
    foreach (values[i]) body.push_back(values[i]);
    segment(v, 'hFF53, body);
  endfunction

  function void marker_qcd(ref byte unsigned v[$]);
    byte unsigned body[$];
    v.delete();
    comp_qcd_values(0, body);
    segment(v, 'hFF5C, body);
  endfunction

  function void marker_qcc(int c, ref byte unsigned v[$]);
    byte unsigned body  [$];
    byte unsigned values[$];
    v.delete();
    body.push_back(8'(c));
    comp_qcd_values(c, values);
    foreach (values[i]) body.push_back(values[i]);
    segment(v, 'hFF5D, body);
  endfunction

  function void marker_rgn(int c, ref byte unsigned v[$]);
    byte unsigned body[$];
    v.delete();
    body.push_back(8'(c));
    body.push_back(8'h00);
    body.push_back(8'(job.comp[c].roi_shift));
    segment(v, 'hFF5E, body);
  endfunction

  function void marker_sot(int part, int unsigned psot, ref byte unsigned v[$]);
    byte unsigned body[$];
    v.delete();
    put16(body, job.tile_index);
    put32(body, psot);
    body.push_back(8'(part));
    body.push_back(8'(tile.tile_parts));
    segment(v, 'hFF90, body);
  endfunction

  // ---------------------------------------------------------------------------
  // Headers
  // ---------------------------------------------------------------------------

  function void add(ref byte unsigned v[$], input string name, input span_kind_e kind,
                    input int block = -1, input int packet = -1);
    span_t span;
    if (v.size() == 0) return;
    span = '{
        offset: out.size(),
        length: v.size(),
        kind: kind,
        name: name,
        block: block,
        packet: packet
    };
    spans.push_back(span);
    foreach (v[i]) out.push_back(v[i]);
  endfunction

  function void main_header();
    byte unsigned v[$];
    byte unsigned a[$];
    byte unsigned b[$];
    v = '{8'hFF, 8'h4F};
    add(v, "SOC", SPAN_MARKER);
    marker_siz(v);
    add(v, "SIZ", SPAN_MARKER);
    marker_cod(v);
    add(v, "COD", SPAN_MARKER);
    comp_cod_values(0, a);
    for (int c = 1; c < job.ncomp; c++) begin
      comp_cod_values(c, b);
      if (a != b) begin
        marker_coc(c, v);
        add(v, $sformatf("COC%0d", c), SPAN_MARKER);
      end
    end
    marker_qcd(v);
    add(v, "QCD", SPAN_MARKER);
    comp_qcd_values(0, a);
    for (int c = 1; c < job.ncomp; c++) begin
      comp_qcd_values(c, b);
      if (a != b) begin
        marker_qcc(c, v);
        add(v, $sformatf("QCC%0d", c), SPAN_MARKER);
      end
    end
    for (int c = 0; c < job.ncomp; c++)
    if (job.comp[c].roi_shift > 0) begin
      marker_rgn(c, v);
      add(v, $sformatf("RGN%0d", c), SPAN_MARKER);
    end
  endfunction

  // Markers of the first tile-part that differ from the main header
  function void tile_header_markers(ref byte unsigned hdr[$]);
    byte unsigned v   [$];
    byte unsigned a   [$];
    byte unsigned b   [$];
    bit           cod;
    bit           qcd;
    hdr.delete();
    if (job.first_tile) return;
    tile_cod_values(a);
    comp_cod_values(0, b);
    cod = (a != main_tile_cod) || (b != main_cod0);
    if (cod) begin
      marker_cod(v);
      foreach (v[i]) hdr.push_back(v[i]);
    end
    for (int c = 1; c < job.ncomp; c++) begin
      comp_cod_values(c, a);
      if (cod ? (a != b) : (a != main_cod_comp[c])) begin
        marker_coc(c, v);
        foreach (v[i]) hdr.push_back(v[i]);
      end
    end
    comp_qcd_values(0, b);
    qcd = (b != main_qcd0);
    if (qcd) begin
      marker_qcd(v);
      foreach (v[i]) hdr.push_back(v[i]);
    end
    for (int c = 1; c < job.ncomp; c++) begin
      comp_qcd_values(c, a);
      if (qcd ? (a != b) : (a != main_qcd_comp[c])) begin
        marker_qcc(c, v);
        foreach (v[i]) hdr.push_back(v[i]);
      end
    end
    for (int c = 0; c < job.ncomp; c++)
    if (job.comp[c].roi_shift != main_rgn[c]) begin
      marker_rgn(c, v);
      foreach (v[i]) hdr.push_back(v[i]);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Codestream
  // ---------------------------------------------------------------------------

  function void assemble(ref byte unsigned tile_header[$]);
    byte unsigned   v    [$];
    int unsigned    psot;
    int             last;
    hd_model_packet pkt;
    if (job.first_tile) main_header();
    for (int part = 0; part < tile.tile_parts; part++) begin
      last = (part + 1 < tile.tile_parts) ? tile.part_first[part+1] : tile.packets.size();
      psot = 14 + ((part == 0) ? tile_header.size() : 0);
      for (int i = tile.part_first[part]; i < last; i++)
      psot += tile.packets[i].header.size() + tile.packets[i].body.size();
      marker_sot(part, psot, v);
      add(v, "SOT", SPAN_MARKER);
      if (part == 0) add(tile_header, "tile header", SPAN_MARKER);
      v = '{8'hFF, 8'h93};
      add(v, "SOD", SPAN_MARKER);
      for (int i = tile.part_first[part]; i < last; i++) begin
        pkt = tile.packets[i];
        add(pkt.header, packet_name(pkt), SPAN_PACKET_HEADER, -1, i);
        foreach (pkt.body_block[j]) begin
          v.delete();
          for (int n = 0; n < pkt.body_length[j]; n++) v.push_back(pkt.body[pkt.body_offset[j]+n]);
          add(v, $sformatf("block %0d", pkt.body_block[j]), SPAN_BLOCK_BYTES, pkt.body_block[j], i);
        end
      end
    end
    if (job.last_tile) begin
      v = '{8'hFF, 8'hD9};
      add(v, "EOC", SPAN_MARKER);
    end
  endfunction

  static function string packet_name(hd_model_packet pkt);
    return $sformatf("packet l%0d r%0d c%0d p%0d", pkt.layer, pkt.res, pkt.comp, pkt.precinct);
  endfunction

  // What lies at a codestream offset, for scoreboard messages
  function string where(int unsigned offset);
    foreach (spans[i])
    if (offset >= spans[i].offset && offset < spans[i].offset + spans[i].length)
      return $sformatf(
          "%s, byte %0d of %0d", spans[i].name, offset - spans[i].offset, spans[i].length
      );
    return "past the end";
  endfunction

  // ---------------------------------------------------------------------------
  // Codestream writer entry
  // ---------------------------------------------------------------------------

  // Frames the packet bytes of each tile-part into the output of one tile, as
  // hd_cs writes it, with the main-header state carried as in run_job(). The
  // output is never cut to OUT_CAP here.
  function void frame_tile(logic [31:0] desc[128], bytes_t parts[$]);
    byte unsigned   tile_header[$];
    hd_model_packet part;

    job = new(desc);
    out.delete();
    spans.delete();
    flags = '0;
    tile = new(job, mem, coder);
    tile.build_quantizers();
    if (job.first_tile) take_main_header();
    tile_header_markers(tile_header);

    tile.packets.delete();
    tile.part_first.delete();
    foreach (parts[i]) begin
      part = new();
      part.header = parts[i];
      tile.part_first.push_back(i);
      tile.packets.push_back(part);
    end
    tile.tile_parts = parts.size();
    assemble(tile_header);

    result = RES_OK;
    flags[FLAG_MAIN_HEADER] = job.first_tile;
    flags[FLAG_EOC] = job.last_tile;
    byte_count = out.size();
    if (job.last_tile) main_valid = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Lane-level entry
  // ---------------------------------------------------------------------------

  // Codes one block from its dispatch record and coefficient words, laid out
  // with a row stride of 2^xcb as the lane's block buffer holds them.
  function hd_model_block code_lane_block(hd_blk_t params, logic [31:0] slot_words[]);
    hd_model_block blk;
    blk = new();
    blk.index = int'(params.index);
    blk.comp = int'(params.comp);
    blk.res = int'(params.res);
    blk.band = int'(params.band);
    blk.width = int'(params.width);
    blk.height = int'(params.height);
    blk.xcb = int'(params.xcb);
    blk.mb = int'(params.mb);
    blk.roi_shift = int'(params.roi_shift);
    blk.style = int'(params.style);
    blk.irreversible = params.irreversible;
    blk.log_weight = int'(params.log_weight);
    blk.code_area = params.code_area;
    blk.words = new[blk.width * blk.height];
    for (int y = 0; y < blk.height; y++)
    for (int x = 0; x < blk.width; x++) blk.words[y*blk.width+x] = slot_words[(y<<blk.xcb)+x];
    coder.code_block(blk, 1);
    return blk;
  endfunction

endclass
