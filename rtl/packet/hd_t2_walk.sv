// =============================================================================
// hd_t2_walk.sv
// Precinct set-up and walk steps of the real run
// =============================================================================

module hd_t2_walk
  import hd_pkg::*;
  import hd_t2_pkg::*;
#(
    parameter int unsigned AHEAD = 2
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       flush,
    // the job's coding styles, for the segment flag of each packet
    /* verilator lint_off UNUSEDSIGNAL */
    input  hd_job_t                    job,
    /* verilator lint_on UNUSEDSIGNAL */
    // packet in hand at the iterator; a layout precinct has no packet
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic                       in_layout,
    input  logic          [COMP_W-1:0] in_comp,
    input  logic          [       3:0] in_layer,
    input  logic          [PART_W-1:0] in_bin,
    input  logic          [TILE_W-1:0] in_px,
    input  logic          [TILE_W-1:0] in_py,
    // band grids of the iterator's component and resolution
    input  logic                       in_single,
    output logic          [       1:0] sel_band,
    input  hd_band_grid_t              band,
    // walk steps
    output logic                       out_valid,
    input  logic                       out_ready,
    output hd_t2_step_t                out,
    // the packet of this tag is empty: its code and body walks end at once
    input  logic                       skip_valid,
    input  logic          [       3:0] skip_tag,
    output logic                       busy
);

  // ---------------------------------------------------------------------------
  // Precinct set-up, one band a clock
  // ---------------------------------------------------------------------------

  // A packet's three bands are read from the band table in three clocks
  // while the iterator holds the packet. Each band's grid arrives a clock
  // after its select, is clipped to the precinct, and products and sums
  // follow in two more stages. The descriptor waits in a queue, so the
  // set-up of the next packet runs while this one is walked.

  typedef struct packed {
    logic              layout;
    logic [3:0]        layer;
    logic [PART_W-1:0] bin;
    logic              multi;
  } head_t;

  typedef struct packed {
    head_t              head;
    hd_t2_pband_t [2:0] bands;
  } desc_t;

  logic                 su_active;
  logic [          1:0] su_band;
  logic [          1:0] reserved;
  logic [$clog2(AHEAD+1)-1:0] queued;
  logic                 su_start;
  logic                 su_room;
  head_t                su_head;
  head_t                a_head;
  head_t                b_head;
  desc_t                su_desc;

  // table read stage
  logic               r_valid;
  logic [        1:0] r_band;
  logic               r_single;
  logic [TILE_W-1:0]  r_px;
  logic [TILE_W-1:0]  r_py;
  head_t              r_head;

  // clip stage
  logic [SPAN_W-1:0]  span_x0;
  logic [SPAN_W-1:0]  span_x1;
  logic [SPAN_W-1:0]  span_y0;
  logic [SPAN_W-1:0]  span_y1;
  logic               a_valid;
  logic [        1:0] a_band;
  logic               a_ok;
  logic [GRID_W-1:0]  a_x0;
  logic [GRID_W-1:0]  a_x1;
  logic [GRID_W-1:0]  a_y0;
  logic [GRID_W-1:0]  a_y1;
  logic [GRID_W-1:0]  a_bx0;
  logic [GRID_W-1:0]  a_by0;
  logic [BLOCK_W-1:0] a_bw;
  logic [BLOCK_W-1:0] a_kbase;
  logic               a_last;

  // product stage
  logic               b_valid;
  logic [        1:0] b_band;
  logic               b_ok;
  logic [CELL_W-1:0]  b_width;
  logic [CELL_W-1:0]  b_height;
  logic [BLOCK_W-1:0] b_rows;
  logic [BLOCK_W-1:0] b_cols;
  logic [BLOCK_W-1:0] b_left;
  logic [BLOCK_W-1:0] b_stride;
  logic [BLOCK_W-1:0] b_kbase;
  logic               b_last;

  assign su_room  = (32'(queued) + 32'(reserved)) < AHEAD;
  assign su_start = !su_active && in_valid && su_room;
  assign sel_band = su_band;
  assign in_ready = su_active && (su_band == 2'd2);

  assign span_x0  = SPAN_W'(r_px) << band.xshift;
  assign span_x1  = SPAN_W'(r_px + 1'b1) << band.xshift;
  assign span_y0  = SPAN_W'(r_py) << band.yshift;
  assign span_y1  = SPAN_W'(r_py + 1'b1) << band.yshift;

  always_ff @(posedge clk) begin
    logic [GRID_W-1:0] x0;
    logic [GRID_W-1:0] x1;
    logic [GRID_W-1:0] y0;
    logic [GRID_W-1:0] y1;
    if (!rst_n || flush) begin
      su_active <= 1'b0;
      su_band   <= '0;
      r_valid   <= 1'b0;
      a_valid   <= 1'b0;
      b_valid   <= 1'b0;
      su_head   <= '0;
      su_desc   <= '0;
    end else begin
      if (su_start) begin
        su_active      <= 1'b1;
        su_band        <= '0;
        su_head.layout <= in_layout;
        su_head.layer  <= in_layer;
        su_head.bin    <= in_bin;
        su_head.multi  <= job.comp[in_comp].style[STYLE_TERMALL] ||
                          job.comp[in_comp].style[STYLE_BYPASS];
      end else if (su_active) begin
        su_band <= su_band + 1'b1;
        if (su_band == 2'd2) begin
          su_active <= 1'b0;
        end
      end

      // the table answers for the band selected a clock before
      r_valid  <= su_active;
      r_band   <= su_band;
      r_head   <= su_head;
      r_single <= in_single;
      r_px     <= in_px;
      r_py     <= in_py;

      // clip the band's block grid to the precinct
      x0 = (span_x0 > SPAN_W'(band.x0)) ? GRID_W'(span_x0) : band.x0;
      y0 = (span_y0 > SPAN_W'(band.y0)) ? GRID_W'(span_y0) : band.y0;
      x1 = (span_x1 < SPAN_W'(band.x1)) ? GRID_W'(span_x1) : band.x1;
      y1 = (span_y1 < SPAN_W'(band.y1)) ? GRID_W'(span_y1) : band.y1;
      a_valid <= r_valid;
      a_head  <= r_head;
      a_band  <= r_band;
      a_last  <= r_band == 2'd2;
      a_ok    <= (!r_single || r_band == '0) && (x1 > x0) && (y1 > y0);
      a_x0    <= x0;
      a_x1    <= x1;
      a_y0    <= y0;
      a_y1    <= y1;
      a_bx0   <= band.x0;
      a_by0   <= band.y0;
      a_bw    <= BLOCK_W'(band.x1 - band.x0);
      a_kbase <= band.kbase;

      // The leaves of a precinct-band follow those of the precinct-bands
      // above it and to its left, so each stays inside its band's range.
      b_valid  <= a_valid;
      b_head   <= a_head;
      b_band   <= a_band;
      b_last   <= a_last;
      b_ok     <= a_ok;
      b_width  <= CELL_W'(a_x1 - a_x0);
      b_height <= CELL_W'(a_y1 - a_y0);
      b_rows   <= BLOCK_W'(BLOCK_W'(a_y0 - a_by0) * BLOCK_W'(a_bw));
      b_cols   <= BLOCK_W'(BLOCK_W'(a_x0 - a_bx0) * BLOCK_W'(a_y1 - a_y0));
      b_left   <= BLOCK_W'(a_x0 - a_bx0);
      b_stride <= BLOCK_W'(a_bw);
      b_kbase  <= a_kbase;

      if (b_valid && b_band == '0) begin
        su_desc.head <= b_head;
      end
      if (b_valid) begin
        su_desc.bands[b_band] <= '{
            valid: b_ok,
            width: b_width,
            height: b_height,
            base: b_kbase + b_rows + b_cols,
            first: b_kbase + b_rows + b_left,
            stride: b_stride
        };
      end
    end
  end

  // the descriptor is complete the clock after its last band
  logic  push;
  logic  c_last;
  desc_t d_in;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      c_last <= 1'b0;
    end else begin
      c_last <= b_valid && b_last;
    end
  end

  assign push = c_last;
  assign d_in = su_desc;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      reserved <= '0;
    end else begin
      reserved <= reserved + 2'(su_start) - 2'(push);
    end
  end

  logic  d_valid;
  logic  d_ready;
  desc_t d;

  hd_fifo #(
      .WIDTH($bits(desc_t)),
      .DEPTH(AHEAD)
  ) u_descs (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (push),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (d_in),
      .out_valid(d_valid),
      .out_ready(d_ready),
      .out_data (d),
      .count    (queued)
  );

  // ---------------------------------------------------------------------------
  // Walk steps, one a clock
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    PH_IDLE,
    PH_BAND,
    PH_BLOCK,
    PH_TERM
  } phase_e;

  phase_e             ph;
  hd_t2_wmode_e       wm;
  logic [        1:0] cur;
  logic [CELL_W-1:0]  x;
  logic [CELL_W-1:0]  y;
  logic [BLOCK_W-1:0] row_k;
  logic [BLOCK_W-1:0] blk_k;
  logic [        3:0] tag;
  logic               skipping;
  logic               fire;
  // the walk reads a band's size, first block and row step
  /* verilator lint_off UNUSEDSIGNAL */
  hd_t2_pband_t       pb;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pb   = d.bands[cur];
  assign fire = out_valid && out_ready;

  // first valid band from a given one
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [2:0] band_from(input desc_t desc, input int from);
    for (int b = 0; b < 3; b++) begin
      if (b >= from && desc.bands[b].valid) return {1'b1, 2'(b)};
    end
    return 3'b000;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [2:0] first_band;
  logic [2:0] next_band;

  assign first_band = band_from(d, 0);
  assign next_band  = band_from(d, int'(cur) + 1);

  always_comb begin
    out       = '0;
    out.walk  = wm;
    out.layer = d.head.layer;
    out.tag   = tag;
    out.multi = d.head.multi;
    out.bin   = d.head.bin;
    out_valid = d_valid && (ph != PH_IDLE);
    case (ph)
      PH_BAND: begin
        out.kind  = WK_BAND;
        out.block = pb.base;
        out.x     = pb.width;
        out.y     = pb.height;
      end
      PH_BLOCK: begin
        out.kind  = WK_BLOCK;
        out.block = blk_k;
        out.x     = x;
        out.y     = y;
      end
      default: begin
        out.kind = (wm == WM_MARK) ? WK_OPEN : (wm == WM_CODE) ? WK_CLOSE : WK_END;
      end
    endcase
  end

  // a layout precinct without blocks is dropped at once
  assign d_ready = (fire && (ph == PH_TERM ? wm == WM_BODY :
                             (wm == WM_LAYOUT && ph == PH_BLOCK && x + 1'b1 == pb.width &&
                              y + 1'b1 == pb.height && !next_band[2]))) ||
                   (ph == PH_IDLE && d_valid && d.head.layout && !first_band[2]);
  assign busy = su_active || r_valid || a_valid || b_valid || c_last || d_valid;

  // a walk starts at its first band, or at its end step when it has none
  function automatic phase_e start_phase(input hd_t2_wmode_e mode, input logic any_band);
    if (!any_band) return (mode == WM_LAYOUT) ? PH_IDLE : PH_TERM;
    return (mode == WM_BODY) ? PH_BLOCK : PH_BAND;
  endfunction

  logic [BLOCK_W-1:0] first_k;

  assign first_k = d.bands[first_band[1:0]].first;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      ph       <= PH_IDLE;
      wm       <= WM_LAYOUT;
      cur      <= '0;
      x        <= '0;
      y        <= '0;
      row_k    <= '0;
      blk_k    <= '0;
      tag      <= '0;
      skipping <= 1'b0;
    end else begin
      case (ph)
        // a descriptor is taken as soon as it is queued
        PH_IDLE: begin
          skipping <= 1'b0;
          if (d_valid) begin
            wm    <= d.head.layout ? WM_LAYOUT : WM_MARK;
            ph    <= start_phase(d.head.layout ? WM_LAYOUT : WM_MARK, first_band[2]);
            cur   <= first_band[1:0];
            x     <= '0;
            y     <= '0;
            row_k <= first_k;
            blk_k <= first_k;
          end
        end

        PH_BAND: begin
          if (fire) begin
            ph <= PH_BLOCK;
          end
        end

        // raster order inside the precinct-band, the next row's first block
        // a band row further on
        PH_BLOCK: begin
          if (fire) begin
            if (x + 1'b1 < pb.width) begin
              x     <= x + 1'b1;
              blk_k <= blk_k + 1'b1;
            end else if (y + 1'b1 < pb.height) begin
              x     <= '0;
              y     <= y + 1'b1;
              row_k <= row_k + pb.stride;
              blk_k <= row_k + pb.stride;
            end else if (next_band[2]) begin
              cur   <= next_band[1:0];
              x     <= '0;
              y     <= '0;
              row_k <= d.bands[next_band[1:0]].first;
              blk_k <= d.bands[next_band[1:0]].first;
              ph    <= (wm == WM_BODY) ? PH_BLOCK : PH_BAND;
            end else begin
              ph <= (wm == WM_LAYOUT) ? PH_IDLE : PH_TERM;
            end
          end
        end

        PH_TERM: begin
          if (fire) begin
            cur   <= first_band[1:0];
            x     <= '0;
            y     <= '0;
            row_k <= first_k;
            blk_k <= first_k;
            case (wm)
              WM_MARK: begin
                wm <= WM_CODE;
                ph <= start_phase(WM_CODE, first_band[2]);
              end
              WM_CODE: begin
                wm <= WM_BODY;
                ph <= start_phase(WM_BODY, first_band[2]);
              end
              default: begin
                ph  <= PH_IDLE;
                tag <= tag + 1'b1;
              end
            endcase
          end
        end

        default: ph <= PH_IDLE;
      endcase

      // An empty packet has no code or body walk: each goes to its end step.
      if (skip_valid && skip_tag == tag && !d.head.layout && ph != PH_IDLE) begin
        skipping <= 1'b1;
      end
      if (skipping && (wm inside {WM_CODE, WM_BODY}) && (ph inside {PH_BAND, PH_BLOCK})) begin
        ph <= PH_TERM;
      end
      if (skipping && ph == PH_TERM && fire && wm == WM_CODE) begin
        ph <= PH_TERM;
        wm <= WM_BODY;
      end
    end
  end

endmodule
