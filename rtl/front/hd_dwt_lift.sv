// =============================================================================
// hd_dwt_lift.sv
// Vertical and horizontal lifting pipeline
// =============================================================================

module hd_dwt_lift
  import hd_pkg::*;
  import hd_dwt_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   flush,
    input  logic          [ COMP_W-1:0]            comp,
    input  hd_dwt_beat_t                           issue_beat,
    input  logic          [        1:0][DWT_W-1:0] issue_pix,
    input  logic                                   row_rd_en,
    input  logic          [ ROW_AW-1:0]            row_rd_addr,
    output logic                                   advance,
    output logic                                   pipe_empty,
    output logic                                   out_empty,
    output hd_dwt_beat_t  [        2:0]            hazard_beats,
    output logic                                   row_done,
    output logic          [LEVEL_W-1:0]            row_done_level,
           hd_coef_if.src                          coef
);

  typedef logic signed [DWT_W-1:0] word_t;
  typedef logic [LIFT_ACC_W-1:0] acc_t;

  // 9/7 scaling products carry the rounding half and are rounded in the next
  // stage, as the lifting products are
  localparam acc_t SCALE_ADDEND = acc_t'(LIFT_HALF);

  // ---------------------------------------------------------------------------
  // Row buffer
  // ---------------------------------------------------------------------------

  logic [PAIR_W-1:0] row_rd_data;
  logic              row_wr_en;
  logic [ROW_AW-1:0] row_wr_addr;
  logic [PAIR_W-1:0] row_wr_data;
  logic [PAIR_W-1:0] row_wr_mask;

  hd_ram_2p #(
      .WIDTH(PAIR_W),
      .DEPTH(ROW_DEPTH)
  ) u_row_buffer (
      .clk    (clk),
      .rd_en  (row_rd_en),
      .rd_addr(row_rd_addr),
      .rd_data(row_rd_data),
      .wr_en  (row_wr_en),
      .wr_addr(row_wr_addr),
      .wr_data(row_wr_data),
      .wr_mask(row_wr_mask)
  );

  // ---------------------------------------------------------------------------
  // Vertical lifting pairs
  // ---------------------------------------------------------------------------

  hd_dwt_beat_t                  va_beat;
  logic         [1:0][DWT_W-1:0] va_r;
  hd_dwt_beat_t [2:0]            va_hazard;
  logic                          va_busy;
  logic                          vb_busy;
  hd_dwt_beat_t                  vb_beat;
  logic         [1:0][DWT_W-1:0] vb_r;
  hd_dwt_beat_t [2:0]            vb_hazard;

  hd_dwt_vpair #(
      .PAIR(0)
  ) u_vert_a (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .advance     (advance),
      .in_beat     (issue_beat),
      .in_x        (issue_pix),
      .late_x      (row_rd_data),
      .out_beat    (va_beat),
      .out_r       (va_r),
      .hazard_beats(va_hazard),
      .busy        (va_busy)
  );

  hd_dwt_vpair #(
      .PAIR(1)
  ) u_vert_b (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .advance     (advance),
      .in_beat     (va_beat),
      .in_x        (va_r),
      .late_x      ('0),
      .out_beat    (vb_beat),
      .out_r       (vb_r),
      .hazard_beats(vb_hazard),
      .busy        (vb_busy)
  );

  // Pair B reads its line state five stages after pair A, so the beats in
  // pair A's first three stages guard both pairs.
  assign hazard_beats = va_hazard;

  // ---------------------------------------------------------------------------
  // Vertical scaling
  // ---------------------------------------------------------------------------

  hd_dwt_beat_t       vs_beat;
  word_t        [1:0] vs_r;
  acc_t         [1:0] vs_low;
  acc_t         [1:0] vs_high;
  acc_t         [1:0] vs_product;
  hd_dwt_beat_t       vt_beat;
  word_t        [1:0] vt_r;
  acc_t         [1:0] vt_product;
  word_t        [1:0] vs_scaled;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      vs_beat.valid <= 1'b0;
      vt_beat.valid <= 1'b0;
    end else if (advance) begin
      vs_beat <= vb_beat;
      vt_beat <= vs_beat;
    end
  end

  // Both constants are applied and the row's parity picks one
  for (genvar c = 0; c < 2; c++) begin : g_vscale
    hd_dwt_cmul #(
        .IN_W    (DWT_W),
        .OUT_W   (LIFT_ACC_W),
        .CONSTANT(longint'(SCALE_LOW))
    ) u_low (
        .x     (vs_r[c]),
        .addend(SCALE_ADDEND),
        .y     (vs_low[c])
    );

    hd_dwt_cmul #(
        .IN_W    (DWT_W),
        .OUT_W   (LIFT_ACC_W),
        .CONSTANT(longint'(SCALE_HIGH))
    ) u_high (
        .x     (vs_r[c]),
        .addend(SCALE_ADDEND),
        .y     (vs_high[c])
    );

    assign vs_product[c] = vs_beat.vhigh ? vs_high[c] : vs_low[c];
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      vs_r       <= vb_r;
      vt_r       <= vs_r;
      vt_product <= vs_product;
    end
  end

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      if (vt_beat.irreversible && !vt_beat.vsingle && !vt_beat.bypass) begin
        vs_scaled[c] = word_t'(lift_word(vt_product[c]));
      end else begin
        vs_scaled[c] = vt_r[c];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Horizontal lifting pairs
  // ---------------------------------------------------------------------------

  hd_dwt_beat_t             ha_beat;
  logic         [DWT_W-1:0] ha_low;
  logic                     ha_low_v;
  logic         [DWT_W-1:0] ha_high;
  logic                     ha_high_v;
  logic                     ha_busy;
  hd_dwt_beat_t             hb_beat;
  logic         [DWT_W-1:0] hb_low;
  logic                     hb_low_v;
  logic         [DWT_W-1:0] hb_high;
  logic                     hb_high_v;
  logic                     hb_busy;

  hd_dwt_hpair #(
      .PAIR(0)
  ) u_horz_a (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .advance       (advance),
      .in_beat       (vt_beat),
      .in_even       (vs_scaled[0]),
      .in_even_valid (vt_beat.has_even),
      .in_odd        (vs_scaled[1]),
      .in_odd_valid  (vt_beat.has_odd),
      .out_beat      (ha_beat),
      .out_low       (ha_low),
      .out_low_valid (ha_low_v),
      .out_high      (ha_high),
      .out_high_valid(ha_high_v),
      .busy          (ha_busy)
  );

  hd_dwt_hpair #(
      .PAIR(1)
  ) u_horz_b (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .advance       (advance),
      .in_beat       (ha_beat),
      .in_even       (ha_low),
      .in_even_valid (ha_low_v),
      .in_odd        (ha_high),
      .in_odd_valid  (ha_high_v),
      .out_beat      (hb_beat),
      .out_low       (hb_low),
      .out_low_valid (hb_low_v),
      .out_high      (hb_high),
      .out_high_valid(hb_high_v),
      .busy          (hb_busy)
  );

  // ---------------------------------------------------------------------------
  // Horizontal scaling
  // ---------------------------------------------------------------------------

  hd_dwt_beat_t hs_beat;
  word_t        hs_low;
  logic         hs_low_v;
  word_t        hs_high;
  logic         hs_high_v;
  logic         hs_scale;
  acc_t         hs_low_product;
  acc_t         hs_high_product;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      hs_beat.valid <= 1'b0;
      hs_low_v      <= 1'b0;
      hs_high_v     <= 1'b0;
    end else if (advance) begin
      hs_beat   <= hb_beat;
      hs_low_v  <= hb_low_v;
      hs_high_v <= hb_high_v;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      hs_low  <= hb_low;
      hs_high <= hb_high;
    end
  end

  assign hs_scale = hs_beat.irreversible && !hs_beat.hsingle && !hs_beat.bypass;

  hd_dwt_cmul #(
      .IN_W    (DWT_W),
      .OUT_W   (LIFT_ACC_W),
      .CONSTANT(longint'(SCALE_LOW))
  ) u_hscale_low (
      .x     (hs_low),
      .addend(SCALE_ADDEND),
      .y     (hs_low_product)
  );

  hd_dwt_cmul #(
      .IN_W    (DWT_W),
      .OUT_W   (LIFT_ACC_W),
      .CONSTANT(longint'(SCALE_HIGH))
  ) u_hscale_high (
      .x     (hs_high),
      .addend(SCALE_ADDEND),
      .y     (hs_high_product)
  );

  hd_dwt_beat_t ht_beat;
  word_t        ht_low;
  logic         ht_low_v;
  word_t        ht_high;
  logic         ht_high_v;
  logic         ht_scale;
  acc_t         ht_low_product;
  acc_t         ht_high_product;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      ht_beat.valid <= 1'b0;
      ht_low_v      <= 1'b0;
      ht_high_v     <= 1'b0;
    end else if (advance) begin
      ht_beat   <= hs_beat;
      ht_low_v  <= hs_low_v;
      ht_high_v <= hs_high_v;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      ht_low          <= hs_low;
      ht_high         <= hs_high;
      ht_scale        <= hs_scale;
      ht_low_product  <= hs_low_product;
      ht_high_product <= hs_high_product;
    end
  end

  // ---------------------------------------------------------------------------
  // Band packing
  // ---------------------------------------------------------------------------

  hd_dwt_beat_t s5_beat;
  word_t        s5_low;
  logic         s5_low_v;
  word_t        s5_high;
  logic         s5_high_v;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s5_beat.valid <= 1'b0;
      s5_low_v      <= 1'b0;
      s5_high_v     <= 1'b0;
    end else if (advance) begin
      s5_beat   <= ht_beat;
      s5_low_v  <= ht_low_v;
      s5_high_v <= ht_high_v;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      s5_low  <= ht_scale ? word_t'(lift_word(ht_low_product)) : ht_low;
      s5_high <= ht_scale ? word_t'(lift_word(ht_high_product)) : ht_high;
    end
  end

  logic        [TILE_W-1:0] delay;
  logic                     coef_odd;
  logic        [TILE_W-1:0] low_col;
  logic        [TILE_W-1:0] high_col;
  logic                     low_last;
  logic                     high_last;
  logic                     to_row;
  logic                     pass;
  logic                     final_push;
  word_t                    low_hold;
  logic                     low_hold_v;
  logic        [TILE_W-1:0] low_hold_col;
  word_t                    high_hold;
  logic                     high_hold_v;
  logic        [TILE_W-1:0] high_hold_col;
  logic                     low_push;
  logic                     high_push;
  hd_dwt_out_t              low_entry;
  hd_dwt_out_t              high_entry;

  // Pair A delays the row by one beat, pair B by one more
  assign delay = s5_beat.irreversible ? TILE_W'(2) : TILE_W'(1);
  assign coef_odd = s5_beat.irreversible ? s5_beat.pair_odd : !s5_beat.pair_odd;
  assign low_col = s5_beat.beat - delay - TILE_W'(s5_beat.start_odd);
  assign high_col = s5_beat.beat - delay;
  assign low_last = s5_beat.low_last;
  assign high_last = s5_beat.high_last;
  assign to_row = s5_beat.to_row;
  assign pass = s5_beat.bypass;
  assign final_push = s5_beat.final_job && (low_last || (pass && s5_beat.last));

  always_comb begin
    low_push              = 1'b0;
    high_push             = 1'b0;
    low_entry             = '0;
    high_entry            = '0;

    low_entry.band        = s5_beat.vhigh ? BAND_LH : BAND_LL;
    low_entry.res         = s5_beat.vhigh ? s5_beat.res : '0;
    low_entry.row         = s5_beat.band_row;
    low_entry.row_end     = low_last;
    low_entry.final_beat  = final_push;
    high_entry.band       = s5_beat.vhigh ? BAND_HH : BAND_HL;
    high_entry.res        = s5_beat.res;
    high_entry.row        = s5_beat.band_row;
    high_entry.row_end    = high_last;
    high_entry.final_beat = final_push;

    if (pass) begin
      low_push = s5_beat.valid && (s5_low_v || s5_high_v);
      low_entry.data[0] = s5_low_v ? s5_low : s5_high;
      low_entry.data[1] = s5_high;
      low_entry.pair = s5_low_v && s5_high_v;
      low_entry.col = TILE_W'({s5_beat.beat, 1'b0}) - TILE_W'(s5_beat.start_odd)
                    + TILE_W'(!s5_low_v);
      low_entry.row_end = s5_beat.last;
    end else begin
      if (s5_low_v && !to_row) begin
        if (coef_odd && low_hold_v) begin
          low_push = 1'b1;
          low_entry.data = {s5_low, low_hold};
          low_entry.pair = 1'b1;
          low_entry.col = low_hold_col;
        end else if (coef_odd || low_last) begin
          low_push = 1'b1;
          low_entry.data[0] = s5_low;
          low_entry.col = low_col;
        end
      end
      if (s5_high_v) begin
        if (coef_odd && high_hold_v) begin
          high_push = 1'b1;
          high_entry.data = {s5_high, high_hold};
          high_entry.pair = 1'b1;
          high_entry.col = high_hold_col;
        end else if (coef_odd || high_last) begin
          high_push = 1'b1;
          high_entry.data[0] = s5_high;
          high_entry.col = high_col;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      low_hold_v  <= 1'b0;
      high_hold_v <= 1'b0;
    end else if (advance && !pass) begin
      if (s5_low_v && !to_row) begin
        low_hold_v <= !coef_odd && !low_last;
      end
      if (s5_high_v) begin
        high_hold_v <= !coef_odd && !high_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      if (s5_low_v) begin
        low_hold     <= s5_low;
        low_hold_col <= low_col;
      end
      if (s5_high_v) begin
        high_hold     <= s5_high;
        high_hold_col <= high_col;
      end
    end
  end

  // Row buffer writes, one coefficient a clock into its half of the pair
  logic [TILE_W-1:0] row_index;
  assign row_index = low_col + TILE_W'(s5_beat.row_odd);
  assign row_wr_en = advance && s5_low_v && to_row && !pass;
  assign row_wr_addr = s5_beat.row_base + ROW_AW'(row_index >> 1);
  assign row_wr_data = {s5_low, s5_low};
  assign row_wr_mask = row_index[0] ? {{DWT_W{1'b1}}, {DWT_W{1'b0}}}
                                    : {{DWT_W{1'b0}}, {DWT_W{1'b1}}};
  assign row_done = advance && s5_beat.valid && s5_beat.low_last && to_row;
  assign row_done_level = s5_beat.level;

  logic unused_beat;
  assign unused_beat = ^{s5_beat, vb_hazard};

  assign pipe_empty = !va_busy && !vb_busy && !vs_beat.valid && !vt_beat.valid && !ha_busy
                   && !hb_busy && !hs_beat.valid && !ht_beat.valid && !s5_beat.valid;

  // ---------------------------------------------------------------------------
  // Output queues
  // ---------------------------------------------------------------------------

  hd_dwt_out u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .comp      (comp),
      .low_push  (low_push && advance),
      .low_entry (low_entry),
      .high_push (high_push && advance),
      .high_entry(high_entry),
      .advance   (advance),
      .out_empty (out_empty),
      .coef      (coef)
  );

endmodule
