// =============================================================================
// hd_rate_blocks.sv
// Bands and blocks of a precinct, a beat a clock, two set-ups held
// =============================================================================

module hd_rate_blocks
  import hd_pkg::*;
  import hd_t2_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           flush,
    // set up the bands of a precinct in the free bank, walk the bank set up
    // last, walk the bank in hand again, or drop the walk in hand
    input  logic                           setup,
    input  logic                           start,
    input  logic                           replay,
    input  logic                           cancel,
    input  hd_coder_op_e                   block_op,
    input  logic                           single_band,
    input  logic              [TILE_W-1:0] px,
    input  logic              [TILE_W-1:0] py,
    output logic              [       1:0] sel_band,
    input  hd_band_grid_t                  band,
           hd_t2_walk_if.iter              walk,
    // blocks of the precinct in hand, the set-up pipeline empty, the beat
    // offered is the walk's last, and the walk's end
    output logic              [ BLOCK_W:0] count,
    output logic                           setup_idle,
    output logic                           ending,
    output logic                           done
);

  typedef enum logic [1:0] {
    B_IDLE,
    B_SETUP,
    B_WALK,
    B_DONE
  } state_e;

  typedef struct packed {
    logic               empty;
    logic [CELL_W-1:0]  width;
    logic [CELL_W-1:0]  height;
    logic [BLOCK_W-1:0] leaf_base;
    logic [BLOCK_W-1:0] first_k;
    logic [BLOCK_W-1:0] stride;
  } band_setup_t;

  state_e                       state;
  band_setup_t [1:0][       2:0] bands;
  logic        [           1:0][BLOCK_W:0] counts;
  logic                         fill_bank;
  logic                         walk_bank;

  // ---------------------------------------------------------------------------
  // Set-up pipeline: table read, clip, products, bases, one band a clock
  // ---------------------------------------------------------------------------

  logic        [           2:0] feed;
  logic        [           1:0] s0_band;
  logic                         s0_valid;
  logic        [ TILE_W-1:0]    s0_px;
  logic        [ TILE_W-1:0]    s0_py;
  logic        [           1:0] s1_band;
  logic                         s1_valid;
  logic        [ GRID_W-1:0]    s1_x0;
  logic        [ GRID_W-1:0]    s1_y0;
  logic        [ GRID_W-1:0]    s1_cx0;
  logic        [ GRID_W-1:0]    s1_cx1;
  logic        [ GRID_W-1:0]    s1_cy0;
  logic        [ GRID_W-1:0]    s1_cy1;
  logic        [BLOCK_W-1:0]    s1_bw;
  logic        [BLOCK_W-1:0]    s1_kbase;
  logic        [           1:0] s2_band;
  logic                         s2_valid;
  logic                         s2_empty;
  logic        [ CELL_W-1:0]    s2_width;
  logic        [ CELL_W-1:0]    s2_height;
  logic        [BLOCK_W-1:0]    s2_rows;
  logic        [BLOCK_W-1:0]    s2_cols;
  logic        [BLOCK_W-1:0]    s2_left;
  logic        [BLOCK_W-1:0]    s2_kbase;
  logic        [BLOCK_W-1:0]    s2_bw;
  logic        [ SPAN_W-1:0]    span_x0;
  logic        [ SPAN_W-1:0]    span_x1;
  logic        [ SPAN_W-1:0]    span_y0;
  logic        [ SPAN_W-1:0]    span_y1;
  logic        [           1:0] last_band;

  assign last_band = single_band ? 2'd0 : 2'd2;
  assign span_x0   = SPAN_W'(s0_px) << band.xshift;
  assign span_x1   = SPAN_W'(s0_px + 1'b1) << band.xshift;
  assign span_y0   = SPAN_W'(s0_py) << band.yshift;
  assign span_y1   = SPAN_W'(s0_py + 1'b1) << band.yshift;
  assign sel_band  = feed[1:0];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      feed     <= 3'd4;
      s0_valid <= 1'b0;
      s0_band  <= '0;
      s0_px    <= '0;
      s0_py    <= '0;
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      fill_bank <= 1'b0;
      s1_band  <= '0;
      s2_band  <= '0;
      s1_x0    <= '0;
      s1_y0    <= '0;
      s1_cx0   <= '0;
      s1_cx1   <= '0;
      s1_cy0   <= '0;
      s1_cy1   <= '0;
      s1_bw    <= '0;
      s1_kbase <= '0;
      s2_empty <= 1'b0;
      s2_width <= '0;
      s2_height <= '0;
      s2_rows  <= '0;
      s2_cols  <= '0;
      s2_left  <= '0;
      s2_kbase <= '0;
      s2_bw    <= '0;
      bands    <= '0;
      counts   <= '0;
    end else begin
      // one band enters the pipeline a clock
      if (setup) begin
        feed      <= 3'd0;
        fill_bank <= !walk_bank;
      end else if (!feed[2]) begin
        feed <= (feed[1:0] == last_band) ? 3'd4 : feed + 1'b1;
      end

      // stage 0: the band table answers a clock after its select
      s0_valid <= !feed[2] && !setup;
      s0_band  <= feed[1:0];
      s0_px    <= px;
      s0_py    <= py;

      // stage 1: the precinct's cells clipped to the band
      s1_valid <= s0_valid && !setup;
      s1_band  <= s0_band;
      s1_x0    <= band.x0;
      s1_y0    <= band.y0;
      s1_cx0   <= (span_x0 > SPAN_W'(band.x0)) ? GRID_W'(span_x0) : band.x0;
      s1_cy0   <= (span_y0 > SPAN_W'(band.y0)) ? GRID_W'(span_y0) : band.y0;
      s1_cx1   <= (span_x1 < SPAN_W'(band.x1)) ? GRID_W'(span_x1) : band.x1;
      s1_cy1   <= (span_y1 < SPAN_W'(band.y1)) ? GRID_W'(span_y1) : band.y1;
      s1_bw    <= BLOCK_W'(band.x1 - band.x0);
      s1_kbase <= band.kbase;

      // stage 2: the products of the leaf base and of the first block
      s2_valid  <= s1_valid && !setup;
      s2_band   <= s1_band;
      s2_empty  <= s1_cx1 <= s1_cx0 || s1_cy1 <= s1_cy0;
      s2_width  <= CELL_W'(s1_cx1 - s1_cx0);
      s2_height <= CELL_W'(s1_cy1 - s1_cy0);
      s2_rows   <= BLOCK_W'(BLOCK_W'(s1_cy0 - s1_y0) * s1_bw);
      s2_cols   <= BLOCK_W'(BLOCK_W'(s1_cx0 - s1_x0) * BLOCK_W'(s1_cy1 - s1_cy0));
      s2_left   <= BLOCK_W'(s1_cx0 - s1_x0);
      s2_kbase  <= s1_kbase;
      s2_bw     <= s1_bw;

      // stage 3: the band's set-up
      if (setup) begin
        for (int b = 0; b < 3; b++) bands[!walk_bank][b].empty <= 1'b1;
        counts[!walk_bank] <= '0;
      end else if (s2_valid) begin
        if (!s2_empty) begin
          counts[fill_bank] <= counts[fill_bank] +
                               (BLOCK_W + 1)'(32'(s2_width) * 32'(s2_height));
        end
        bands[fill_bank][s2_band].empty     <= s2_empty;
        bands[fill_bank][s2_band].width     <= s2_width;
        bands[fill_bank][s2_band].height    <= s2_height;
        bands[fill_bank][s2_band].leaf_base <= s2_kbase + s2_rows + s2_cols;
        bands[fill_bank][s2_band].first_k   <= s2_kbase + s2_rows + s2_left;
        bands[fill_bank][s2_band].stride    <= s2_bw;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Walk: a band beat, then the band's blocks in raster order
  // ---------------------------------------------------------------------------

  band_setup_t [        2:0] walked;
  logic        [        1:0] cur;
  logic                      head;
  logic        [ CELL_W-1:0] cx;
  logic        [ CELL_W-1:0] cy;
  logic        [BLOCK_W-1:0] row_k;
  logic        [BLOCK_W-1:0] block_k;
  logic                      fire;
  logic        [        2:0] next_band;
  logic        [        2:0] first_band;
  logic                      setup_done;
  logic                      take;
  logic                      take_bank;

  // First band at or after b that holds blocks, or 4 for none. A set-up
  // marks every band empty first, so the bands past the last one fed stay
  // empty.
  function automatic logic [2:0] band_from(input logic [2:0] b, input band_setup_t [2:0] set);
    logic [2:0] found;
    found = 3'd4;
    for (int i = 2; i >= 0; i--) begin
      if (3'(i) >= b && !set[i].empty) found = 3'(i);
    end
    return found;
  endfunction

  // A new walk takes the bank set up last as soon as its set-up is done, and
  // a replay takes the bank in hand at once.
  always_comb begin
    take      = 1'b0;
    take_bank = walk_bank;
    if (state == B_SETUP || ((state == B_IDLE || state == B_DONE) && start && !setup)) begin
      take      = setup_done;
      take_bank = fill_bank;
    end else if ((state == B_IDLE || state == B_DONE) && replay) begin
      take = 1'b1;
    end
  end

  assign walked     = bands[walk_bank];
  assign fire       = walk.valid && walk.ready;
  assign next_band  = band_from(3'(cur) + 3'd1, walked);
  assign first_band = band_from(3'd0, bands[take_bank]);
  assign setup_done = feed[2] && !s0_valid && !s1_valid && !s2_valid;
  assign setup_idle = setup_done && state != B_SETUP;
  assign count      = counts[walk_bank];
  assign ending     = state == B_WALK && !head && !(cx + 1'b1 < walked[cur].width) &&
                      !(cy + 1'b1 < walked[cur].height) && next_band[2];
  assign done       = state == B_DONE;

  assign walk.valid  = state == B_WALK;
  assign walk.op     = head ? COP_BAND : block_op;
  assign walk.width  = walked[cur].width;
  assign walk.height = walked[cur].height;
  assign walk.base   = walked[cur].leaf_base;
  assign walk.block  = block_k;
  assign walk.x      = cx;
  assign walk.y      = cy;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state     <= B_IDLE;
      walk_bank <= 1'b0;
      cur       <= '0;
      head      <= 1'b0;
      cx        <= '0;
      cy        <= '0;
      row_k     <= '0;
      block_k   <= '0;
    end else begin
      case (state)
        B_IDLE, B_DONE: begin
          if (start && !take) begin
            state <= B_SETUP;
          end
        end

        B_WALK: begin
          if (cancel) begin
            state <= B_DONE;
          end else if (fire) begin
            if (head) begin
              head <= 1'b0;
            end else if (cx + 1'b1 < walked[cur].width) begin
              cx      <= cx + 1'b1;
              block_k <= block_k + 1'b1;
            end else if (cy + 1'b1 < walked[cur].height) begin
              cx      <= '0;
              cy      <= cy + 1'b1;
              row_k   <= row_k + walked[cur].stride;
              block_k <= row_k + walked[cur].stride;
            end else if (next_band[2]) begin
              state <= B_DONE;
            end else begin
              cur     <= next_band[1:0];
              head    <= 1'b1;
              cx      <= '0;
              cy      <= '0;
              row_k   <= walked[next_band[1:0]].first_k;
              block_k <= walked[next_band[1:0]].first_k;
            end
          end
        end

        default: ;
      endcase

      if (take) begin
        walk_bank <= take_bank;
        if (first_band[2]) begin
          state <= B_DONE;
        end else begin
          cur     <= first_band[1:0];
          head    <= 1'b1;
          cx      <= '0;
          cy      <= '0;
          row_k   <= bands[take_bank][first_band[1:0]].first_k;
          block_k <= bands[take_bank][first_band[1:0]].first_k;
          state   <= B_WALK;
        end
      end
    end
  end

endmodule
