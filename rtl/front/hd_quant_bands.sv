// =============================================================================
// hd_quant_bands.sv
// Band geometry table for one component
// =============================================================================

module hd_quant_bands
  import hd_pkg::*;
  import hd_geom_pkg::*;
  import hd_quant_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic                         start,
    input logic         [   COMP_W-1:0] comp,
    input logic                         rct,
    // The component record also holds fields for ingest and the lanes.
    /* verilator lint_off UNUSEDSIGNAL */
    input hd_comp_cfg_t                 cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input hd_box_t                      tile,
    input logic         [    BLOCK_W:0] first_in,
    input logic         [ROI_RECTS-1:0] roi_enable,
    input hd_rect_t     [ROI_RECTS-1:0] roi_rect,

    output logic                      busy,
    output logic                      entry_valid,
    output logic      [  QBAND_W-1:0] entry_index,
    output hd_qband_t                 entry,
    output hd_qrect_t [ROI_RECTS-1:0] entry_rects,
    output logic      [    BLOCK_W:0] first_out
);

  typedef enum logic [2:0] {
    SETUP_IDLE,
    SETUP_BOX,
    SETUP_CELLS,
    SETUP_MULTIPLY,
    SETUP_DIVIDE,
    SETUP_ROI,
    SETUP_WRITE
  } setup_state_e;

  setup_state_e                    state;
  logic         [     QBAND_W-1:0] index;
  logic         [       RES_W-1:0] res;
  hd_band_e                        band;
  hd_box_t                         box;
  logic                            present;
  logic         [             3:0] xcb_clip;
  logic         [             3:0] ycb_clip;
  logic         [      TILE_W-1:0] across;
  logic         [      TILE_W-1:0] down;
  logic         [BLOCK_W+TILE_W:0] product;
  logic         [             3:0] mul_step;
  logic         [       BLOCK_W:0] running;
  logic         [     PLANE_W-1:0] mb;
  logic         [             5:0] divide_step;
  logic         [            11:0] remainder;
  logic         [     RECIP_W-1:0] recip;
  logic         [             1:0] rect_index;
  hd_qrect_t    [   ROI_RECTS-1:0] rects;

  // ---------------------------------------------------------------------------
  // Combinational helpers
  // ---------------------------------------------------------------------------

  logic         [             3:0] precinct_x;
  logic         [             3:0] precinct_y;
  logic         [             7:0] precinct_byte;
  logic         [             4:0] exponent;
  logic         [            10:0] mantissa;
  logic         [             1:0] band_gain;
  logic                            rct_gain;
  logic         [      TILE_W-1:0] span_x;
  logic         [      TILE_W-1:0] span_y;

  assign precinct_byte = cfg.precincts[res];
  assign precinct_x    = precinct_byte[3:0];
  assign precinct_y    = precinct_byte[7:4];
  assign band_gain     = (band == BAND_LL) ? 2'd0 : (band == BAND_HH) ? 2'd2 : 2'd1;
  assign rct_gain      = rct && !cfg.irreversible && (comp == 2'd1 || comp == 2'd2);
  assign exponent      = cfg.steps[index][15:11];
  assign mantissa      = cfg.steps[index][10:0];
  assign span_x        = TILE_W'(box.x1 - box.x0);
  assign span_y        = TILE_W'(box.y1 - box.y0);

  // ---------------------------------------------------------------------------
  // Reciprocal step and ROI mapping
  // ---------------------------------------------------------------------------

  // floor(2^36 / (2048 + mu)) by restoring division, one quotient bit a clock
  logic [11:0] divisor;
  logic [12:0] trial;
  logic        dividend_bit;
  logic [ 5:0] shift_amount;

  assign divisor      = 12'd2048 + 12'(mantissa);
  assign dividend_bit = (divide_step == 6'd0);
  assign trial        = {remainder[11:0], dividend_bit};
  assign shift_amount = 6'(6'(QUANT_SHIFT_BASE) + 6'(cfg.precision) - 6'(exponent));

  logic     [ 4:0] level;
  logic            x_high;
  logic            y_high;
  logic            rect_on;
  hd_rect_t        rect;
  logic     [33:0] rect_x0;
  logic     [33:0] rect_x1;
  logic     [33:0] rect_y0;
  logic     [33:0] rect_y1;
  logic     [ 1:0] margin;

  assign level   = (res == 3'd0) ? 5'(cfg.levels) : 5'(cfg.levels) - 5'(res) + 5'd1;
  assign x_high  = (band == BAND_HL || band == BAND_HH);
  assign y_high  = (band == BAND_LH || band == BAND_HH);
  assign margin  = cfg.irreversible ? 2'd2 : 2'd1;
  assign rect    = roi_rect[rect_index];
  assign rect_on = roi_enable[rect_index] && (cfg.roi_shift != '0);

  function automatic logic [33:0] grid_floor(input logic [31:0] origin, input logic [15:0] offset,
                                             input logic high, input logic [4:0] lvl);
    logic signed [33:0] value;
    value = $signed(34'(origin) + 34'(offset)) - (high ? $signed(34'(1) << (lvl - 5'd1)) : 34'sd0);
    return 34'(value >>> lvl);
  endfunction

  function automatic logic [33:0] grid_ceil(input logic [31:0] origin, input logic [15:0] offset,
                                            input logic high, input logic [4:0] lvl);
    logic signed [33:0] value;
    value = $signed(34'(origin) + 34'(offset)) - (high ? $signed(34'(1) << (lvl - 5'd1)) : 34'sd0) +
        $signed((34'(1) << lvl) - 34'd1);
    return 34'(value >>> lvl);
  endfunction

  // clamp a mapped edge into [lo, hi] and make it band-local
  function automatic logic [TILE_W-1:0] band_local(input logic [33:0] value, input logic [31:0] lo,
                                                   input logic [31:0] hi);
    logic signed [33:0] edge_value;
    edge_value = $signed(value);
    if (edge_value < $signed(34'(lo))) begin
      return '0;
    end
    if (edge_value > $signed(34'(hi))) begin
      return TILE_W'(hi - lo);
    end
    return TILE_W'(value - 34'(lo));
  endfunction

  assign rect_x0 = grid_floor(tile.x0, rect.x0, x_high, level) - 34'(margin);
  assign rect_x1 = grid_ceil(tile.x0, rect.x1, x_high, level) + 34'(margin);
  assign rect_y0 = grid_floor(tile.y0, rect.y0, y_high, level) - 34'(margin);
  assign rect_y1 = grid_ceil(tile.y0, rect.y1, y_high, level) + 34'(margin);

  always_comb begin
    if (cfg.irreversible) begin
      mb = PLANE_W'(cfg.guard) + PLANE_W'(exponent) - PLANE_W'(1);
    end else begin
      mb = PLANE_W'(cfg.guard) + PLANE_W'(cfg.precision) + PLANE_W'(rct_gain)
         + PLANE_W'(band_gain) - PLANE_W'(1);
    end
  end

  assign busy      = (state != SETUP_IDLE);
  assign first_out = running;

  // ---------------------------------------------------------------------------
  // Band walk
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state       <= SETUP_IDLE;
      index       <= '0;
      res         <= '0;
      band        <= BAND_LL;
      running     <= '0;
      entry_valid <= 1'b0;
    end else begin
      entry_valid <= 1'b0;
      case (state)
        SETUP_IDLE: begin
          if (start) begin
            state   <= SETUP_BOX;
            index   <= '0;
            res     <= '0;
            band    <= BAND_LL;
            running <= first_in;
          end
        end

        SETUP_BOX: begin
          present  <= (res <= cfg.levels);
          box      <= band_box(tile, cfg.levels, res, band);
          xcb_clip <= cblk_exp(cfg.xcb, precinct_x, res);
          ycb_clip <= cblk_exp(cfg.ycb, precinct_y, res);
          state    <= SETUP_CELLS;
        end

        SETUP_CELLS: begin
          if (!present || box_empty(box)) begin
            present <= 1'b0;
            across  <= '0;
            down    <= '0;
          end else begin
            across <= TILE_W'(cells(box.x0, box.x1, xcb_clip));
            down   <= TILE_W'(cells(box.y0, box.y1, ycb_clip));
          end
          product  <= '0;
          mul_step <= '0;
          state    <= SETUP_MULTIPLY;
        end

        SETUP_MULTIPLY: begin
          if (down[mul_step]) begin
            product <= product + ((BLOCK_W + TILE_W + 1)'(across) << mul_step);
          end
          mul_step <= mul_step + 4'd1;
          if (mul_step == 4'(TILE_W - 1)) begin
            divide_step <= '0;
            remainder   <= '0;
            recip       <= cfg.irreversible ? '0 : RECIP_W'(1);
            rect_index  <= '0;
            state       <= cfg.irreversible ? SETUP_DIVIDE : SETUP_ROI;
          end
        end

        SETUP_DIVIDE: begin
          if (trial >= {1'b0, divisor}) begin
            remainder <= 12'(trial - {1'b0, divisor});
            recip     <= {recip[RECIP_W-2:0], 1'b1};
          end else begin
            remainder <= 12'(trial);
            recip     <= {recip[RECIP_W-2:0], 1'b0};
          end
          divide_step <= divide_step + 6'd1;
          if (divide_step == 6'(RECIP_NUMERATOR)) begin
            state <= SETUP_ROI;
          end
        end

        SETUP_ROI: begin
          rects[rect_index].enable <= rect_on && present;
          rects[rect_index].x0     <= band_local(rect_x0, box.x0, box.x1);
          rects[rect_index].x1     <= band_local(rect_x1, box.x0, box.x1);
          rects[rect_index].y0     <= band_local(rect_y0, box.y0, box.y1);
          rects[rect_index].y1     <= band_local(rect_y1, box.y0, box.y1);
          rect_index               <= rect_index + 2'd1;
          if (rect_index == 2'(ROI_RECTS - 1)) begin
            state <= SETUP_WRITE;
          end
        end

        SETUP_WRITE: begin
          entry_valid   <= 1'b1;
          entry_index   <= index;
          entry.present <= present;
          entry.xcb     <= xcb_clip[2:0];
          entry.ycb     <= ycb_clip[2:0];
          entry.x_phase <= 6'(box.x0) & ((6'd1 << xcb_clip) - 6'd1);
          entry.y_phase <= 6'(box.y0) & ((6'd1 << ycb_clip) - 6'd1);
          entry.width   <= present ? TILE_W'(span_x) : '0;
          entry.height  <= present ? TILE_W'(span_y) : '0;
          entry.across  <= across;
          entry.first   <= running;
          entry.mb      <= mb;
          entry.recip   <= recip;
          entry.shift   <= cfg.irreversible ? shift_amount : 6'd0;
          entry_rects   <= rects;
          running       <= running + (BLOCK_W + 1)'(product);
          if (index == QBAND_W'(QBANDS - 1)) begin
            state <= SETUP_IDLE;
          end else begin
            index <= index + 1'b1;
            if (res == 3'd0 || band == BAND_HH) begin
              res  <= res + 3'd1;
              band <= BAND_HL;
            end else begin
              band <= hd_band_e'(band + 2'd1);
            end
            state <= SETUP_BOX;
          end
        end

        default: state <= SETUP_IDLE;
      endcase
    end
  end

endmodule
