// =============================================================================
// hd_t2_iter.sv
// Precinct and packet order of a tile
// =============================================================================

module hd_t2_iter
  import hd_pkg::*;
  import hd_t2_pkg::*;
#(
    parameter bit DRY = 1'b0
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      flush,
    // only the tile box, counts, progression and precinct sizes are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  hd_job_t                   job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hd_res_grid_t              res,
    input  logic                      start_pre,
    input  logic                      start_pkt,
    // packets of one layer only, in the job's order
    input  logic                      one_layer = 1'b0,
    input  logic         [       3:0] walk_layer = '0,
    input  logic                      advance,
    output logic                      ready,
    output logic                      done,
    output logic         [COMP_W-1:0] it_comp,
    output logic         [ RES_W-1:0] it_res,
    output logic         [       4:0] it_layer,
    output logic         [GRID_W-1:0] it_px,
    output logic         [GRID_W-1:0] it_py,
    output logic         [PREC_W-1:0] it_prec
);

  localparam int unsigned RESOLUTIONS = LEVELS_LIMIT + 1;

  typedef enum logic [4:0] {
    IT_IDLE,
    IT_PRE_RES,
    IT_PRE_NEXT,
    IT_PKT_RES,
    IT_PKT_NEXT,
    IT_NEXT_CR,
    IT_POS_SCAN,
    IT_POS_OUTER,
    IT_POS_ROW,
    IT_POS_MASK,
    IT_POS_PICK,
    IT_POS_CHECK,
    IT_POS_PREC,
    IT_POS_INDEX,
    IT_POS_MOVE,
    IT_READY,
    IT_DONE
  } state_e;

  state_e             state;
  logic               pre;
  logic               single;
  logic               positional;
  logic               layer_major;
  logic               res_valid;
  logic               last_prec;
  logic   [RES_W-1:0] res_max;

  // The dry run visits every layer in turn, which gives the same packet sizes.
  assign positional = (!DRY || single) && (job.prog inside {PROG_RPCL, PROG_PCRL, PROG_CPRL});
  assign layer_major = DRY || (job.prog == PROG_LRCP);
  assign res_valid   = (int'(it_comp) < int'(job.ncomp)) && (it_res <= job.comp[it_comp].levels) &&
                       (res.x1 != res.x0) && (res.y1 != res.y0);
  assign last_prec = (it_px + 1'b1 == res.x1) && (it_py + 1'b1 == res.y1);
  assign ready = state == IT_READY;
  assign done = state == IT_DONE;

  always_comb begin
    res_max = '0;
    for (int c = 0; c < int'(COMPS_MAX); c++) begin
      if (c < int'(job.ncomp) && RES_W'(job.comp[c].levels) > res_max) begin
        res_max = RES_W'(job.comp[c].levels);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Positions for RPCL, PCRL and CPRL
  // ---------------------------------------------------------------------------

  // Each component and resolution in play starts its precincts at the
  // multiples of its own step on the reference grid, and at the tile origin
  // where that is unaligned. The next position is therefore the next
  // multiple of the smallest step over the pairs in play, with only the
  // pairs that start a precinct row there for a move along a row, so no
  // position that starts no precinct is visited. The steps, the origin flags
  // and the pairs with precincts are registered once at the start.
  localparam int unsigned PAIRS = COMPS_MAX * RESOLUTIONS;
  localparam int unsigned PAIR_W = $clog2(PAIRS);

  logic [      31:0] pos_x;
  logic [      31:0] pos_y;
  logic [       2:0] down;
  logic [       3:0] pos_ppx;
  logic [       3:0] pos_ppy;
  logic [       4:0] exp_x;
  logic [       4:0] exp_y;
  logic [      31:0] mask_x;
  logic [      31:0] mask_y;
  logic [      31:0] origin_x;
  logic [      31:0] origin_y;
  logic [GRID_W-1:0] pos_px;
  logic [GRID_W-1:0] pos_py;

  assign down = job.comp[it_comp].levels - it_res;
  assign pos_ppx = job.comp[it_comp].precincts[it_res][3:0];
  assign pos_ppy = job.comp[it_comp].precincts[it_res][7:4];
  assign exp_x = 5'(pos_ppx) + 5'(down);
  assign exp_y = 5'(pos_ppy) + 5'(down);
  assign mask_x = (32'd1 << exp_x) - 32'd1;
  assign mask_y = (32'd1 << exp_y) - 32'd1;
  assign origin_x = ((job.tx0 + (32'd1 << down) - 32'd1) >> down) << down;
  assign origin_y = ((job.ty0 + (32'd1 << down) - 32'd1) >> down) << down;
  assign pos_px = GRID_W'(((pos_x + (32'd1 << down) - 32'd1) >> down) >> pos_ppx);
  assign pos_py = GRID_W'(((pos_y + (32'd1 << down) - 32'd1) >> down) >> pos_ppy);

  // per pair, by index comp * RESOLUTIONS + res
  logic [PAIRS-1:0]      pair_ok;
  logic [PAIRS-1:0][4:0] pair_ex;
  logic [PAIRS-1:0][4:0] pair_ey;
  logic [PAIRS-1:0]      pair_ox;
  logic [PAIRS-1:0]      pair_oy;
  logic [PAIR_W-1:0]     scan;
  logic [PAIR_W-1:0]     pick;
  logic                  pick_first;
  logic [PAIRS-1:0]      at_pos;
  logic [RES_W-1:0]      outer_res;
  logic [COMP_W-1:0]     outer_comp;

  // pairs in play: one resolution for RPCL, one component for CPRL, all for
  // PCRL
  logic [PAIRS-1:0] play;

  always_comb begin
    for (int i = 0; i < int'(PAIRS); i++) begin
      case (job.prog)
        PROG_RPCL: play[i] = pair_ok[i] && (i % int'(RESOLUTIONS) == int'(outer_res));
        PROG_CPRL: play[i] = pair_ok[i] && (i / int'(RESOLUTIONS) == int'(outer_comp));
        default:   play[i] = pair_ok[i];
      endcase
    end
  end

  function automatic logic [5:0] trailing_zeros(input logic [31:0] value);
    for (int b = 0; b < 32; b++) begin
      if (value[b]) return 6'(b);
    end
    return 6'd32;
  endfunction

  // smallest step over a set of pairs
  function automatic logic [4:0] min_step(input logic [PAIRS-1:0] set,
                                          input logic [PAIRS-1:0][4:0] step);
    logic [4:0] m;
    m = 5'd31;
    for (int i = 0; i < int'(PAIRS); i++) begin
      if (set[i] && step[i] < m) m = step[i];
    end
    return m;
  endfunction

  logic [      5:0] tz_x;
  logic [      5:0] tz_y;
  logic [PAIRS-1:0] row_at;
  logic [PAIRS-1:0] col_at;
  logic [PAIRS-1:0] col_origin;
  logic [      4:0] ex_row;
  logic [      4:0] ey_play;
  logic [     31:0] next_x;
  logic [     31:0] next_y;
  logic [     31:0] first_x;

  assign tz_x = trailing_zeros(pos_x);
  assign tz_y = trailing_zeros(pos_y);

  always_comb begin
    for (int i = 0; i < int'(PAIRS); i++) begin
      // the pair starts a precinct row at pos_y, a column at pos_x
      row_at[i]     = play[i] && ((6'(pair_ey[i]) <= tz_y) || (pos_y == job.ty0 && pair_oy[i]));
      col_at[i]     = (6'(pair_ex[i]) <= tz_x) || (pos_x == job.tx0 && pair_ox[i]);
      col_origin[i] = row_at[i] && ((6'(pair_ex[i]) <= trailing_zeros(job.tx0)) || pair_ox[i]);
    end
  end

  assign ex_row  = min_step(row_at, pair_ex);
  assign ey_play = min_step(play, pair_ey);
  assign next_x  = ((pos_x >> ex_row) + 32'd1) << ex_row;
  assign next_y  = ((pos_y >> ey_play) + 32'd1) << ey_play;
  // a row starts at the tile's left edge or at the first step after it
  assign first_x = (col_origin != '0) ? job.tx0 : ((job.tx0 >> ex_row) + 32'd1) << ex_row;

  // the first row of the pairs in play
  logic [PAIRS-1:0] row_origin;
  logic [     31:0] first_y;

  always_comb begin
    for (int i = 0; i < int'(PAIRS); i++) begin
      row_origin[i] = play[i] && ((6'(pair_ey[i]) <= trailing_zeros(job.ty0)) || pair_oy[i]);
    end
  end

  assign first_y = (row_origin != '0) ? job.ty0 : ((job.ty0 >> ey_play) + 32'd1) << ey_play;

  // next pair at this position after the one in hand
  logic             pick_found;
  logic [PAIR_W-1:0] pick_next;

  always_comb begin
    pick_found = 1'b0;
    pick_next  = '0;
    for (int i = int'(PAIRS) - 1; i >= 0; i--) begin
      if (at_pos[i] && (pick_first || PAIR_W'(i) > pick)) begin
        pick_found = 1'b1;
        pick_next  = PAIR_W'(i);
      end
    end
  end

  // the outer loop of the order has a next value
  logic outer_more;

  assign outer_more = (job.prog == PROG_RPCL) ? (outer_res != res_max) :
                      (job.prog == PROG_CPRL) ? (int'(outer_comp) + 1 < int'(job.ncomp)) : 1'b0;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state    <= IT_IDLE;
      pre      <= 1'b0;
      single   <= 1'b0;
      it_comp  <= '0;
      it_res   <= '0;
      it_layer <= '0;
      it_px    <= '0;
      it_py    <= '0;
      it_prec  <= '0;
      pos_x    <= '0;
      pos_y    <= '0;
      pair_ok  <= '0;
      pair_ex  <= '0;
      pair_ey  <= '0;
      pair_ox  <= '0;
      pair_oy  <= '0;
      scan     <= '0;
      pick     <= '0;
      pick_first <= 1'b0;
      at_pos   <= '0;
      outer_res  <= '0;
      outer_comp <= '0;
    end else if (start_pre || start_pkt) begin
      scan       <= '0;
      outer_res  <= '0;
      outer_comp <= '0;
      pre      <= start_pre;
      single   <= start_pkt && one_layer;
      it_comp  <= '0;
      it_res   <= '0;
      it_layer <= (start_pkt && one_layer) ? 5'(walk_layer) : '0;
      pos_x    <= job.tx0;
      pos_y    <= job.ty0;
      state    <= start_pre ? IT_PRE_RES : IT_PKT_RES;
      if (start_pkt && (one_layer || !DRY) &&
          (job.prog inside {PROG_RPCL, PROG_PCRL, PROG_CPRL})) begin
        state <= IT_POS_SCAN;
      end
    end else begin
      case (state)
        IT_READY: begin
          if (advance) begin
            state <= pre ? IT_PRE_NEXT : IT_PKT_NEXT;
          end
        end

        // precincts by component and resolution, for the node layout
        IT_PRE_RES: begin
          if (int'(it_comp) >= int'(job.ncomp)) begin
            state <= IT_DONE;
          end else if (res_valid) begin
            it_px   <= res.x0;
            it_py   <= res.y0;
            it_prec <= '0;
            state   <= IT_READY;
          end else begin
            state <= IT_PRE_NEXT;
          end
        end

        IT_PRE_NEXT: begin
          if (res_valid && !last_prec) begin
            it_prec <= it_prec + 1'b1;
            if (it_px + 1'b1 == res.x1) begin
              it_px <= res.x0;
              it_py <= it_py + 1'b1;
            end else begin
              it_px <= it_px + 1'b1;
            end
            state <= IT_READY;
          end else begin
            state <= IT_PRE_RES;
            if (it_res == RES_W'(LEVELS_LIMIT)) begin
              it_res  <= '0;
              it_comp <= it_comp + 1'b1;
              // it_comp wraps to zero after the fourth component
              if (int'(it_comp) + 1 >= int'(job.ncomp)) begin
                state <= IT_DONE;
              end
            end else begin
              it_res <= it_res + 1'b1;
            end
          end
        end

        IT_PKT_RES: begin
          if (res_valid) begin
            it_px   <= res.x0;
            it_py   <= res.y0;
            it_prec <= '0;
            state   <= IT_READY;
          end else begin
            state <= IT_NEXT_CR;
          end
        end

        // layers of a position follow one another
        IT_PKT_NEXT: begin
          if (positional) begin
            if (single || it_layer + 1'b1 == job.layers) begin
              state <= IT_POS_PICK;
            end else begin
              it_layer <= it_layer + 1'b1;
              state    <= IT_READY;
            end
          end else if (!last_prec) begin
            it_prec <= it_prec + 1'b1;
            if (it_px + 1'b1 == res.x1) begin
              it_px <= res.x0;
              it_py <= it_py + 1'b1;
            end else begin
              it_px <= it_px + 1'b1;
            end
            state <= IT_READY;
          end else begin
            state <= IT_NEXT_CR;
          end
        end

        // LRCP: layer, resolution, component; RLCP: resolution, layer, component
        IT_NEXT_CR: begin
          state <= IT_PKT_RES;
          if (int'(it_comp) + 1 < int'(job.ncomp)) begin
            it_comp <= it_comp + 1'b1;
          end else begin
            it_comp <= '0;
            if (single) begin
              if (it_res == res_max) begin
                state <= IT_DONE;
              end
              it_res <= it_res + 1'b1;
            end else if (layer_major) begin
              if (it_res == res_max) begin
                it_res <= '0;
                if (it_layer + 1'b1 == job.layers) begin
                  state <= IT_DONE;
                end
                it_layer <= it_layer + 1'b1;
              end else begin
                it_res <= it_res + 1'b1;
              end
            end else begin
              if (it_layer + 1'b1 == job.layers) begin
                it_layer <= '0;
                if (it_res == res_max) begin
                  state <= IT_DONE;
                end
                it_res <= it_res + 1'b1;
              end else begin
                it_layer <= it_layer + 1'b1;
              end
            end
          end
        end

        // steps, origin flags and precincts of every pair, one a clock
        IT_POS_SCAN: begin
          pair_ok[scan] <= res_valid;
          pair_ex[scan] <= exp_x;
          pair_ey[scan] <= exp_y;
          pair_ox[scan] <= (origin_x & mask_x) != '0;
          pair_oy[scan] <= (origin_y & mask_y) != '0;
          scan          <= scan + 1'b1;
          if (it_res == RES_W'(RESOLUTIONS - 1)) begin
            it_res  <= '0;
            it_comp <= it_comp + 1'b1;
          end else begin
            it_res <= it_res + 1'b1;
          end
          if (scan == PAIR_W'(PAIRS - 1)) begin
            state <= IT_POS_OUTER;
          end
        end

        // first row of the pairs in play, or the next value of the outer loop
        IT_POS_OUTER: begin
          if (play == '0 || first_y >= job.ty1) begin
            if (outer_more) begin
              outer_res  <= outer_res + 1'b1;
              outer_comp <= outer_comp + 1'b1;
            end else begin
              state <= IT_DONE;
            end
          end else begin
            pos_y <= first_y;
            state <= IT_POS_ROW;
          end
        end

        // first position of a row
        IT_POS_ROW: begin
          pos_x <= first_x;
          state <= IT_POS_MASK;
        end

        // the pairs that start a precinct at the position
        IT_POS_MASK: begin
          for (int i = 0; i < int'(PAIRS); i++) begin
            at_pos[i] <= row_at[i] && col_at[i] && (pos_x < job.tx1);
          end
          pick_first <= 1'b1;
          state      <= IT_POS_PICK;
        end

        // the next of them in the order's inner loop
        IT_POS_PICK: begin
          pick_first <= 1'b0;
          if (pick_found) begin
            pick    <= pick_next;
            it_comp <= COMP_W'(int'(pick_next) / int'(RESOLUTIONS));
            it_res  <= RES_W'(int'(pick_next) % int'(RESOLUTIONS));
            state   <= IT_POS_CHECK;
          end else begin
            state <= IT_POS_MOVE;
          end
        end

        IT_POS_CHECK: begin
          it_px <= pos_px;
          it_py <= pos_py;
          state <= IT_POS_PREC;
        end

        // precinct index: the row product first, then the column
        IT_POS_PREC: begin
          it_prec <= PREC_W'(GRID_W'(it_py - res.y0)) * PREC_W'(GRID_W'(res.x1 - res.x0));
          state   <= IT_POS_INDEX;
        end

        IT_POS_INDEX: begin
          it_prec  <= it_prec + PREC_W'(it_px - res.x0);
          it_layer <= single ? 5'(walk_layer) : '0;
          state    <= IT_READY;
        end

        // along the row, then to the next row, then the outer loop
        IT_POS_MOVE: begin
          if (next_x < job.tx1) begin
            pos_x <= next_x;
            state <= IT_POS_MASK;
          end else if (next_y < job.ty1) begin
            pos_y <= next_y;
            state <= IT_POS_ROW;
          end else if (outer_more) begin
            outer_res  <= outer_res + 1'b1;
            outer_comp <= outer_comp + 1'b1;
            state      <= IT_POS_OUTER;
          end else begin
            state <= IT_DONE;
          end
        end

        default: ;
      endcase
    end
  end

endmodule
