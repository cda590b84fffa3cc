// =============================================================================
// hd_t2_coder.sv
// Pipelined packet header coder, one contribution a clock
// =============================================================================

module hd_t2_coder
  import hd_pkg::*;
  import hd_t2_pkg::*;
#(
    parameter bit DRY         = 1'b0,
    parameter bit TRIAL       = 1'b0,
    // the fields read only after the tree wait in a RAM, not in the tree
    parameter bit PAYLOAD_RAM = 1'b0
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  flush,
          hd_t2_contrib_if.coder in,
          hd_t2_hdr_if.coder     out
);

  localparam int unsigned LEVELS = TREE_LEVELS;
  // A segment's length field holds Lblock plus floor(log2 p) bits.
  localparam int unsigned HEAD_W = 136;
  localparam int unsigned FIELD_W = SEG_LEN_W + 7;
  localparam int unsigned BEAT_W = HEAD_W + SEGS_BEAT * FIELD_W;
  localparam int unsigned BEAT_LEN_W = $clog2(BEAT_W + 1);

  // ---------------------------------------------------------------------------
  // Pipeline control
  // ---------------------------------------------------------------------------

  typedef enum logic {
    ST_IDLE,
    ST_RUN
  } state_e;

  state_e state;
  logic   advance;
  logic   tree_busy;
  logic   accept;

  // A clear or a new trial waits for the tree levels to empty. A clear drops
  // the node each level holds, and the steps of a trial never share the
  // levels with those of the trial before.
  assign in.ready = advance && !((in.op inside {COP_CLEAR, COP_TRIAL}) && tree_busy);
  assign accept   = in.valid && in.ready;

  // ---------------------------------------------------------------------------
  // Beat payload
  // ---------------------------------------------------------------------------

  // The address stage and every tree level move on the same advance, so a
  // beat reaches the leaf level a fixed number of advances after it enters.
  // With PAYLOAD_RAM the fields that only the head and segment stages read
  // wait that long in a ring of a two-port RAM, and the tree registers carry
  // zeros in their place.
  typedef struct packed {
    logic                                first;
    logic                                included;
    logic                                nonempty;
    logic                                restart;
    logic [PASS_W-1:0]                   new_passes;
    logic [LBLOCK_W-1:0]                 lblock;
    logic [LBLOCK_W-1:0]                 lblock_need;
    logic [SEG_W-1:0]                    seg_count;
    logic [SEGS_BEAT-1:0][SEG_LEN_W-1:0] seg_length;
    logic [SEGS_BEAT-1:0][2:0]           seg_log2;
  } payload_t;

  localparam int unsigned RING = 64;
  localparam int unsigned RING_W = $clog2(RING);

  // the fields that the tree reads stay in the beat
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic payload_t payload_of(input hd_coder_beat_t beat);
    payload_t payload;
    payload.first       = beat.first;
    payload.included    = beat.included;
    payload.nonempty    = beat.nonempty;
    payload.restart     = beat.restart;
    payload.new_passes  = beat.new_passes;
    payload.lblock      = beat.lblock;
    payload.lblock_need = beat.lblock_need;
    payload.seg_count   = beat.seg_count;
    payload.seg_length  = beat.seg_length;
    payload.seg_log2    = beat.seg_log2;
    return payload;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic hd_coder_beat_t with_payload(input hd_coder_beat_t beat,
                                                  input payload_t payload);
    hd_coder_beat_t joined;
    joined             = beat;
    joined.first       = payload.first;
    joined.included    = payload.included;
    joined.nonempty    = payload.nonempty;
    joined.restart     = payload.restart;
    joined.new_passes  = payload.new_passes;
    joined.lblock      = payload.lblock;
    joined.lblock_need = payload.lblock_need;
    joined.seg_count   = payload.seg_count;
    joined.seg_length  = payload.seg_length;
    joined.seg_log2    = payload.seg_log2;
    return joined;
  endfunction

  // ---------------------------------------------------------------------------
  // Band shape and node addresses
  // ---------------------------------------------------------------------------

  logic [ LEVELS-1:0][NODE_W-1:0] bases;
  logic [ LEVELS-1:0][NODE_W-1:0] band_bases;
  logic [ LEVELS-1:0][NODE_W-1:0] row_base;
  logic [ LEVELS-1:0][CELL_W-1:0] level_width;
  logic [LEVEL_W-1:0]             top;
  logic [ CELL_W-1:0]             row_y;
  logic [ LEVELS-1:0][NODE_W-1:0] row_next;
  logic [ LEVELS-1:0][NODE_W-1:0] addr_next;
  logic [LEVEL_W-1:0]             band_top;

  function automatic logic [LEVEL_W-1:0] levels_above(input logic [CELL_W-1:0] cells);
    logic [LEVEL_W-1:0] level;
    level = '0;
    for (int k = 0; k < int'(LEVELS); k++) begin
      if ((CELL_W + 1)'(cells) > ((CELL_W + 1)'(1) << k)) level = LEVEL_W'(k + 1);
    end
    return level;
  endfunction

  assign band_top = (levels_above(
      in.width
  ) > levels_above(
      in.height
  )) ? levels_above(
      in.width
  ) : levels_above(
      in.height
  );

  // level bases by constant multiplies of the leaf base
  localparam int unsigned PRODUCT_W = BLOCK_W + BASE_FACTOR_W;

  always_comb begin
    for (int k = 0; k < int'(LEVELS); k++) begin
      band_bases[k] = NODE_W'((PRODUCT_W'(in.base) * PRODUCT_W'(base_factor(k))) >> base_shift(k));
    end
  end

  // Blocks come in raster order, so a row step moves each level's row base
  // by its width when the row crosses a node boundary of that level.
  always_comb begin
    for (int k = 0; k < int'(LEVELS); k++) begin
      row_next[k] = row_base[k];
      if ((in.y >> k) != (row_y >> k)) begin
        row_next[k] = row_base[k] + NODE_W'(level_width[k]);
      end
      addr_next[k] = bases[k] + row_next[k] + NODE_W'(in.x >> k);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      bases       <= '0;
      row_base    <= '0;
      level_width <= '0;
      top         <= '0;
      row_y       <= '0;
    end else if (accept) begin
      if (in.op == COP_BAND) begin
        bases    <= band_bases;
        row_base <= '0;
        row_y    <= '0;
        top      <= band_top;
        for (int k = 0; k < int'(LEVELS); k++) begin
          level_width[k] <= CELL_W'(((CELL_W + 1)'(in.width) + ((CELL_W + 1)'(1) << k) - 1'b1) >> k);
        end
      end else if (in.op inside {COP_LAYOUT, COP_MARK, COP_CODE}) begin
        row_base <= row_next;
        row_y    <= in.y;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Address stage
  // ---------------------------------------------------------------------------

  logic a_valid;
  hd_coder_tree_t a_stage;
  logic [LEVELS-1:0] a_fresh;
  logic [LEVELS-1:0] in_fresh;
  hd_coder_beat_t in_beat;
  logic restart;

  // A layout walk visits the blocks of a band in raster order, once a tile
  // before any other walk, so its step at a node's first block, whose
  // coordinates are multiples of the node size, is the node's first step of
  // the tile. A trial's marking walk visits every block of its packet in the
  // same order before any other step of the trial, so its step there is the
  // node's first step of the trial.
  always_comb begin
    for (int k = 0; k < int'(LEVELS); k++) begin
      in_fresh[k] = (in.op == COP_LAYOUT || (TRIAL && in.op == COP_MARK && in.trial)) &&
                    ((in.x & ((CELL_W'(1) << k) - 1'b1)) == '0) &&
                    ((in.y & ((CELL_W'(1) << k) - 1'b1)) == '0);
    end
  end

  always_comb begin
    in_beat.op          = in.op;
    in_beat.trial       = in.trial;
    in_beat.sop         = in.sop;
    in_beat.eph         = in.eph;
    in_beat.nonempty    = in.nonempty;
    in_beat.restart     = restart;
    in_beat.layer       = in.layer;
    in_beat.first       = in.first;
    in_beat.last        = in.last;
    in_beat.included    = in.included;
    in_beat.new_passes  = in.new_passes;
    in_beat.zero_planes = in.zero_planes;
    in_beat.lblock      = LBLOCK_W'(in.lblock);
    in_beat.lblock_need = LBLOCK_W'(in.lblock_need);
    in_beat.seg_count   = in.seg_count;
    in_beat.seg_log2    = in.seg_log2;
    for (int i = 0; i < int'(SEGS_BEAT); i++) begin
      in_beat.seg_length[i] = SEG_LEN_W'(in.seg_length[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      a_valid <= 1'b0;
      a_stage <= '0;
      a_fresh <= '0;
    end else if (advance) begin
      a_fresh      <= accept ? in_fresh : '0;
      a_valid      <= accept && (in.op != COP_CLEAR) && (in.op != COP_BAND);
      a_stage      <= '0;
      a_stage.beat <= PAYLOAD_RAM ? with_payload(in_beat, '0) : in_beat;
      a_stage.top  <= top;
      // A level visits only nodes below its node count, so only the bits of
      // that range travel down the tree.
      for (int k = 0; k < int'(LEVELS); k++) begin
        a_stage.addr[k] <= addr_next[k] & NODE_W'((32'd1 << level_addr_bits(k)) - 1);
      end
      a_stage.layout    <= in.op == COP_LAYOUT;
      a_stage.mark      <= (in.op == COP_MARK) && in.first;
      a_stage.code_incl <= (in.op == COP_CODE) && in.first && !in.included;
      a_stage.code_zbp  <= (in.op == COP_CODE) && in.first && !in.included && (in.new_passes != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Tree levels, top first
  // ---------------------------------------------------------------------------

  // stage[k] holds the contribution whose level-k node is being read
  logic [LEVELS:0] stage_valid;
  hd_coder_tree_t [LEVELS:0] stage;
  // the leaf level's flags end there
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LEVELS:0][LEVELS-1:0] stage_fresh;
  /* verilator lint_on UNUSEDSIGNAL */
  logic clear_now;

  assign stage_valid[LEVELS] = a_valid;
  assign stage[LEVELS]       = a_stage;
  assign stage_fresh[LEVELS] = a_fresh;
  assign clear_now           = accept && in.op == COP_CLEAR;

  for (genvar k = LEVELS - 1; k >= 0; k--) begin : g_level
    hd_t2_level #(
        .LEVEL (k),
        .NODES (level_nodes(k)),
        .LEVELS(LEVELS),
        .TRIAL (TRIAL)
    ) u_level (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .advance  (advance),
        .clear    (clear_now),
        .in_valid (stage_valid[k+1]),
        .in       (stage[k+1]),
        .in_fresh (stage_fresh[k+1]),
        .out_valid(stage_valid[k]),
        .out      (stage[k]),
        .out_fresh(stage_fresh[k])
    );
  end

  assign tree_busy = a_valid || (|stage_valid[LEVELS-1:0]);

  // ---------------------------------------------------------------------------
  // Packet numbers
  // ---------------------------------------------------------------------------

  // Packets are numbered in the order of their opens since the last clear,
  // which is the order of every stage's packet count. The packer counts
  // them, so the number does not travel with every beat.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      restart <= 1'b1;
    end else if (accept && in.op == COP_CLEAR) begin
      restart <= 1'b1;
    end else if (accept && in.op == COP_OPEN) begin
      restart <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Payload ring
  // ---------------------------------------------------------------------------

  // A beat's payload is written as it enters the address stage and read as
  // it enters the leaf level, LEVELS advances later, so the word is in hand
  // while the beat is at the leaf level and is taken with it into t0. The
  // read word holds while the pipeline waits.
  // the ring's input is read by the bound checker where there is no ring
  /* verilator lint_off UNUSEDSIGNAL */
  payload_t ring_in;
  /* verilator lint_on UNUSEDSIGNAL */
  payload_t leaf_payload;

  assign ring_in = payload_of(in_beat);

  if (PAYLOAD_RAM) begin : g_ring

    logic [RING_W-1:0] ring;

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        ring <= '0;
      end else if (advance) begin
        ring <= ring + 1'b1;
      end
    end

    hd_ram_2p #(
        .WIDTH ($bits(payload_t)),
        .DEPTH (RING),
        .MASKED(1'b0)
    ) u_payload (
        .clk    (clk),
        .rd_en  (advance),
        .rd_addr(ring - RING_W'(LEVELS)),
        .rd_data(leaf_payload),
        .wr_en  (advance),
        .wr_addr(ring),
        .wr_data(ring_in),
        .wr_mask('1)
    );

  end else begin : g_no_ring

    assign leaf_payload = '0;

  end

  // ---------------------------------------------------------------------------
  // Header fields
  // ---------------------------------------------------------------------------

  // head: tree or inclusion bit, zero bit-planes, pass count, Lblock increase
  logic                              h_valid;
  hd_coder_beat_t                    h_beat;
  logic           [      HEAD_W-1:0] h_bits;
  logic           [  BEAT_LEN_W-1:0] h_len;
  logic           [             4:0] h_lblock;
  logic           [             4:0] lblock_now;

  logic           [      HEAD_W-1:0] head_bits;
  logic           [  BEAT_LEN_W-1:0] head_len;
  logic           [      BITS_W-1:0] pcode_bits;
  logic           [BITS_COUNT_W-1:0] pcode_len;
  logic           [             4:0] lblock_inc;
  logic           [             4:0] lblock_new;
  // the level addresses and tree lows end at the last level
  /* verilator lint_off UNUSEDSIGNAL */
  hd_coder_tree_t                    t0;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [ INCL_BITS_W-1:0] incl_code;
  logic           [  ZBP_BITS_W-1:0] zbp_code;

  // The leaf level reads the deepest node macro, so its result is registered
  // before the head stage.
  logic                              leaf_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      leaf_valid <= 1'b0;
      t0         <= '0;
    end else if (advance) begin
      leaf_valid <= stage_valid[0];
      t0         <= stage[0];
      if (PAYLOAD_RAM) begin
        t0.beat <= with_payload(stage[0].beat, leaf_payload);
      end
    end
  end

  // tree codes arrive from their top bit down and are aligned to bit 0 here
  assign incl_code = INCL_BITS_W'(t0.incl_bits >> (7'(INCL_BITS_W) - 7'(t0.incl_len)));
  assign zbp_code  = ZBP_BITS_W'(t0.zbp_bits >> (8'(ZBP_BITS_W) - 8'(t0.zbp_len)));

  always_comb begin
    {pcode_bits, pcode_len} = pass_code(t0.beat.new_passes);
    lblock_inc = (t0.beat.lblock_need > t0.beat.lblock) ? t0.beat.lblock_need - t0.beat.lblock : '0;
    lblock_new = t0.beat.lblock + lblock_inc;
    head_bits = '0;
    head_len = '0;
    if (t0.beat.op == COP_OPEN) begin
      head_bits = HEAD_W'(t0.beat.nonempty);
      head_len  = BEAT_LEN_W'(1);
    end else if (t0.beat.op == COP_CODE && t0.beat.first) begin
      if (t0.beat.included) begin
        head_bits = HEAD_W'(t0.beat.new_passes != '0);
        head_len  = BEAT_LEN_W'(1);
      end else begin
        head_bits = HEAD_W'(incl_code);
        head_len  = BEAT_LEN_W'(t0.incl_len);
      end
      if (t0.beat.new_passes != '0) begin
        if (!t0.beat.included) begin
          head_bits = (head_bits << t0.zbp_len) | HEAD_W'(zbp_code);
          head_len  = head_len + BEAT_LEN_W'(t0.zbp_len);
        end
        head_bits = (head_bits << pcode_len) | HEAD_W'(pcode_bits);
        head_len = head_len + BEAT_LEN_W'(pcode_len);
        head_bits = (head_bits << (lblock_inc + 1'b1)) |
                    HEAD_W'(((HEAD_W'(1) << lblock_inc) - HEAD_W'(1)) << 1);
        head_len = head_len + BEAT_LEN_W'(lblock_inc) + 1'b1;
      end
    end
  end

  // later beats of a contribution use the Lblock of its first beat
  assign lblock_now = (t0.beat.op == COP_CODE && t0.beat.first) ? lblock_new : h_lblock;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      h_valid  <= 1'b0;
      h_beat   <= '0;
      h_bits   <= '0;
      h_len    <= '0;
      h_lblock <= '0;
    end else if (advance) begin
      h_valid <= leaf_valid && (t0.beat.op inside {COP_OPEN, COP_CODE, COP_CLOSE});
      h_beat  <= t0.beat;
      h_bits  <= head_bits;
      h_len   <= head_len;
      if (leaf_valid && t0.beat.op == COP_CODE) begin
        h_lblock <= lblock_now;
      end
    end
  end

  // segment lengths, two a stage
  logic                            g1_valid;
  hd_coder_beat_t                  g1_beat;
  logic           [    BEAT_W-1:0] g1_bits;
  logic           [BEAT_LEN_W-1:0] g1_len;
  logic                            g2_valid;
  hd_coder_beat_t                  g2_beat;
  logic           [    BEAT_W-1:0] g2_bits;
  logic           [BEAT_LEN_W-1:0] g2_len;
  logic           [           4:0] g_lblock;

  function automatic logic [BEAT_W+BEAT_LEN_W-1:0] add_segment(
      input logic [BEAT_W-1:0] bits, input logic [BEAT_LEN_W-1:0] len, input logic enable,
      input logic [4:0] lblock, input logic [2:0] log2, input logic [SEG_LEN_W-1:0] length);
    logic [5:0] width;
    width = 6'(lblock) + 6'(log2);
    if (enable) begin
      bits = (bits << width) | BEAT_W'(length);
      len  = len + BEAT_LEN_W'(width);
    end
    return {bits, len};
  endfunction

  logic                  seg_on_h;
  logic                  seg_on_g1;
  logic [    BEAT_W-1:0] g1_bits_next;
  logic [BEAT_LEN_W-1:0] g1_len_next;
  logic [    BEAT_W-1:0] g2_bits_next;
  logic [BEAT_LEN_W-1:0] g2_len_next;

  assign seg_on_h  = h_beat.op == COP_CODE && (!h_beat.first || h_beat.new_passes != '0);
  assign seg_on_g1 = g1_beat.op == COP_CODE && (!g1_beat.first || g1_beat.new_passes != '0);

  always_comb begin
    {g1_bits_next, g1_len_next} = {BEAT_W'(h_bits), h_len};
    {g1_bits_next, g1_len_next} = add_segment(
      g1_bits_next,
      g1_len_next,
      seg_on_h && h_beat.seg_count > SEG_W'(0),
      h_lblock,
      h_beat.seg_log2[0],
      h_beat.seg_length[0]
    );
    {g1_bits_next, g1_len_next} = add_segment(
      g1_bits_next,
      g1_len_next,
      seg_on_h && h_beat.seg_count > SEG_W'(1),
      h_lblock,
      h_beat.seg_log2[1],
      h_beat.seg_length[1]
    );
    {g2_bits_next, g2_len_next} = add_segment(
      g1_bits,
      g1_len,
      seg_on_g1 && g1_beat.seg_count > SEG_W'(2),
      g_lblock,
      g1_beat.seg_log2[2],
      g1_beat.seg_length[2]
    );
    {g2_bits_next, g2_len_next} = add_segment(
      g2_bits_next,
      g2_len_next,
      seg_on_g1 && g1_beat.seg_count > SEG_W'(3),
      g_lblock,
      g1_beat.seg_log2[3],
      g1_beat.seg_length[3]
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      g1_valid <= 1'b0;
      g1_beat  <= '0;
      g1_bits  <= '0;
      g1_len   <= '0;
      g_lblock <= '0;
      g2_valid <= 1'b0;
      g2_beat  <= '0;
      g2_bits  <= '0;
      g2_len   <= '0;
    end else if (advance) begin
      g1_valid <= h_valid;
      g1_beat  <= h_beat;
      g1_bits  <= g1_bits_next;
      g1_len   <= g1_len_next;
      g_lblock <= h_lblock;
      g2_valid <= g1_valid;
      g2_beat  <= g1_beat;
      g2_bits  <= g2_bits_next;
      g2_len   <= g2_len_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Bit packer
  // ---------------------------------------------------------------------------

  logic pack_busy;

  hd_t2_pack #(
      .DRY   (DRY),
      .BEAT_W(BEAT_W)
  ) u_pack (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .advance    (advance),
      .in_valid   (g2_valid),
      .in_beat    (g2_beat),
      .in_bits    (g2_bits),
      .in_len     (g2_len),
      .out_valid  (out.valid),
      .out_ready  (out.ready),
      .out_data   (out.data),
      .out_count  (out.count),
      .done       (out.done),
      .done_packet(out.packet),
      .done_bytes (out.bytes),
      .done_plain (out.plain),
      .busy       (pack_busy)
  );

  assign state = (tree_busy || leaf_valid || h_valid || g1_valid || g2_valid || pack_busy) ?
                 ST_RUN :
                 ST_IDLE;
  assign out.idle = state == ST_IDLE;

endmodule
