// =============================================================================
// hd_t2_iter.sv
// Precinct and packet order of a tile
// =============================================================================

module hd_t2_iter
  import hd_pkg::*;
  import hd_geom_pkg::*;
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
    output logic         [TILE_W-1:0] it_px,
    output logic         [TILE_W-1:0] it_py,
    output logic         [PREC_W-1:0] it_prec
);

  localparam int unsigned RESOLUTIONS = LEVELS_LIMIT + 1;

  typedef enum logic [3:0] {
    IT_IDLE,
    IT_PRE_RES,
    IT_PRE_NEXT,
    IT_PKT_RES,
    IT_PKT_NEXT,
    IT_NEXT_CR,
    IT_POS_SCAN,
    IT_POS_WAIT,
    IT_POS_PX,
    IT_POS_PREC,
    IT_POS_INDEX,
    IT_READY,
    IT_DONE
  } state_e;

  state_e             state;
  logic               pre;
  logic               single;
  logic               positional;
  logic               positional_start;
  logic               layer_major;
  logic               res_valid;
  logic               last_prec;
  logic   [RES_W-1:0] res_max;

  // The precinct grid on res belongs to the pair selected a clock before.
  // A state that reads it waits while the pair is newer than the grid.
  logic                res_known;
  logic   [COMP_W-1:0] res_comp;
  logic   [ RES_W-1:0] res_res;
  logic                res_fresh;

  // The dry run visits every layer in turn, which gives the same packet sizes.
  assign positional = (!DRY || single) && (job.prog inside {PROG_RPCL, PROG_PCRL, PROG_CPRL});
  assign positional_start = (!DRY || one_layer) &&
                            (job.prog inside {PROG_RPCL, PROG_PCRL, PROG_CPRL});
  assign layer_major = DRY || (job.prog == PROG_LRCP);
  assign res_fresh = res_known && res_comp == it_comp && res_res == it_res;
  assign res_valid = (int'(res_comp) < int'(job.ncomp)) && (res_res <= job.comp[res_comp].levels) &&
                     (res.cols != '0) && (res.rows != '0);
  assign last_prec = (it_px + 1'b1 == res.cols) && (it_py + 1'b1 == res.rows);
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
  // Precincts of RPCL, PCRL and CPRL
  // ---------------------------------------------------------------------------

  // Each component and resolution (a pair) starts its precincts at the
  // multiples of its own step on the reference grid, and at the tile origin
  // where its first precinct is cut by it. The search visits only positions
  // where a pair in play starts a precinct: the rows at the multiples of the
  // smallest row step of the pairs in play, and in each row the columns at
  // the multiples of the smallest column step of the pairs that start that
  // row. Every position and row so visited holds a packet, so a packet
  // costs a fixed number of clocks. The search runs ahead of the packet in
  // hand by one candidate.
  localparam int unsigned PAIRS = COMPS_MAX * RESOLUTIONS;
  localparam int unsigned PAIR_W = $clog2(PAIRS);

  logic [       2:0] down;
  logic [       3:0] pos_ppx;
  logic [       3:0] pos_ppy;
  logic [       4:0] exp_x;
  logic [       4:0] exp_y;
  logic [      31:0] mask_x;
  logic [      31:0] mask_y;
  logic [      32:0] origin_x;
  logic [      32:0] origin_y;
  logic [      31:0] out_x;
  logic [      31:0] out_y;
  logic [TILE_W-1:0] pos_px;
  logic [TILE_W-1:0] pos_py;

  // the pair in hand: it_comp and it_res
  assign down = job.comp[it_comp].levels - it_res;
  assign pos_ppx = job.comp[it_comp].precincts[it_res][3:0];
  assign pos_ppy = job.comp[it_comp].precincts[it_res][7:4];
  assign exp_x = 5'(pos_ppx) + 5'(down);
  assign exp_y = 5'(pos_ppy) + 5'(down);
  assign mask_x = (32'd1 << exp_x) - 32'd1;
  assign mask_y = (32'd1 << exp_y) - 32'd1;
  assign origin_x = 33'(ceil_shift(job.tx0, 5'(down))) << down;
  assign origin_y = 33'(ceil_shift(job.ty0, 5'(down))) << down;
  assign pos_px = TILE_W'(ceil_shift(out_x, 5'(down)) >> pos_ppx);
  assign pos_py = TILE_W'(ceil_shift(out_y, 5'(down)) >> pos_ppy);

  // Pairs by index comp * RESOLUTIONS + res, registered by a scan at the
  // start: precincts present, steps, and a first precinct cut by the origin.
  logic [PAIRS-1:0]      pair_ok;
  logic [PAIRS-1:0][4:0] pair_ex;
  logic [PAIRS-1:0][4:0] pair_ey;
  logic [PAIRS-1:0]      pair_ox;
  logic [PAIRS-1:0]      pair_oy;
  logic [PAIR_W-1:0]     scan_pair;

  logic [PAIR_W-1:0]     grid_pair;

  assign scan_pair = PAIR_W'(int'(it_comp) * int'(RESOLUTIONS) + int'(it_res));
  assign grid_pair = PAIR_W'(int'(res_comp) * int'(RESOLUTIONS) + int'(res_res));

  typedef enum logic [3:0] {
    SR_IDLE,
    SR_SCAN,
    SR_SCAN_LAST,
    SR_OUTER,
    SR_FIRST_Y,
    SR_ROW,
    SR_ROW_STEP,
    SR_FIRST_X,
    SR_POS,
    SR_PICK,
    SR_END
  } search_e;

  search_e           search;
  logic [RES_W-1:0]  outer_res;
  logic [COMP_W-1:0] outer_comp;
  logic [PAIRS-1:0]  play;
  logic [      31:0] pos_x;
  logic [      31:0] pos_y;
  logic [       5:0] tz_x0;
  logic [       5:0] tz_y0;
  logic [       4:0] step_y;
  logic [       4:0] step_x;
  logic              origin_row;
  logic              origin_col;
  logic              play_any;
  logic [PAIRS-1:0]  row_at;
  logic [PAIRS-1:0]  at_pos;

  // pairs in play: one resolution for RPCL, one component for CPRL, all for
  // PCRL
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
    logic [5:0] count;
    count = 6'd32;
    for (int b = 31; b >= 0; b--) begin
      if (value[b]) count = 6'(b);
    end
    return count;
  endfunction

  // smallest step over a set of pairs, as a tree
  function automatic logic [4:0] min_step(input logic [PAIRS-1:0] set,
                                          input logic [PAIRS-1:0][4:0] step);
    logic [31:0][4:0] tree;
    tree = '1;
    for (int i = 0; i < int'(PAIRS); i++) begin
      if (set[i]) tree[i] = step[i];
    end
    for (int width = 16; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        tree[i] = (tree[2*i+1] < tree[2*i]) ? tree[2*i+1] : tree[2*i];
      end
    end
    return tree[0];
  endfunction

  // Next multiple of 2^step after a position. It is 2^32 after the last
  // precinct step of the grid, so the sum keeps 33 bits.
  function automatic logic [32:0] next_multiple(input logic [31:0] value, input logic [4:0] step);
    return {1'b0, value | ((32'd1 << step) - 32'd1)} + 33'd1;
  endfunction

  logic [PAIRS-1:0] row_origin;
  logic [PAIRS-1:0] row_next;
  logic [PAIRS-1:0] col_origin;
  logic [PAIRS-1:0] col_at;
  logic [      5:0] tz_x;
  logic [      5:0] tz_y;

  assign tz_x = trailing_zeros(pos_x);
  assign tz_y = trailing_zeros(pos_y);

  always_comb begin
    for (int i = 0; i < int'(PAIRS); i++) begin
      row_origin[i] = play[i] && ((6'(pair_ey[i]) <= tz_y0) || pair_oy[i]);
      row_next[i]   = play[i] && ((6'(pair_ey[i]) <= tz_y) || (pos_y == job.ty0 && pair_oy[i]));
      col_origin[i] = row_at[i] && ((6'(pair_ex[i]) <= tz_x0) || pair_ox[i]);
      col_at[i]     = row_at[i] && ((6'(pair_ex[i]) <= tz_x) || (pos_x == job.tx0 && pair_ox[i]));
    end
  end

  // the candidate: the lowest pair left at the position
  logic              cand_valid;
  logic              cand_take;
  logic [PAIR_W-1:0] cand_pair;
  logic [      31:0] cand_x;
  logic [      31:0] cand_y;
  logic [PAIR_W-1:0] pick;
  logic              pick_last;
  logic              pick_go;
  logic [      32:0] next_x;
  logic [      32:0] next_y;
  logic              outer_more;

  always_comb begin
    pick = '0;
    for (int i = int'(PAIRS) - 1; i >= 0; i--) begin
      if (at_pos[i]) pick = PAIR_W'(i);
    end
  end

  assign pick_last  = (at_pos & ~(PAIRS'(1) << pick)) == '0;
  assign pick_go    = search == SR_PICK && !cand_valid;
  assign next_x     = next_multiple(pos_x, step_x);
  assign next_y     = next_multiple(pos_y, step_y);
  assign outer_more = (job.prog == PROG_RPCL) ? (outer_res != res_max) :
                      (job.prog == PROG_CPRL) ? (int'(outer_comp) + 1 < int'(job.ncomp)) : 1'b0;

  // the outer loop is the resolution for RPCL and the component for CPRL
  logic [ RES_W-1:0] outer_res_up;
  logic [COMP_W-1:0] outer_comp_up;

  assign outer_res_up  = (job.prog == PROG_RPCL) ? outer_res + 1'b1 : outer_res;
  assign outer_comp_up = (job.prog == PROG_RPCL) ? outer_comp : outer_comp + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      search     <= SR_IDLE;
      pair_ok    <= '0;
      pair_ex    <= '0;
      pair_ey    <= '0;
      pair_ox    <= '0;
      pair_oy    <= '0;
      outer_res  <= '0;
      outer_comp <= '0;
      pos_x      <= '0;
      pos_y      <= '0;
      tz_x0      <= '0;
      tz_y0      <= '0;
      step_x     <= '0;
      step_y     <= '0;
      origin_row <= 1'b0;
      origin_col <= 1'b0;
      play_any   <= 1'b0;
      row_at     <= '0;
      at_pos     <= '0;
      cand_valid <= 1'b0;
      cand_pair  <= '0;
      cand_x     <= '0;
      cand_y     <= '0;
    end else if (start_pre || start_pkt) begin
      search     <= (start_pkt && positional_start) ? SR_SCAN : SR_IDLE;
      pair_ok    <= '0;
      outer_res  <= '0;
      outer_comp <= '0;
      tz_x0      <= trailing_zeros(job.tx0);
      tz_y0      <= trailing_zeros(job.ty0);
      cand_valid <= 1'b0;
    end else begin
      if (cand_take) begin
        cand_valid <= 1'b0;
      end

      case (search)
        // it_comp and it_res step over the pairs, and each pair's grid
        // follows it by a clock
        SR_SCAN: begin
          if (res_known) begin
            pair_ok[grid_pair] <= res_valid;
          end
          pair_ex[scan_pair] <= exp_x;
          pair_ey[scan_pair] <= exp_y;
          pair_ox[scan_pair] <= (origin_x & {1'b0, mask_x}) != '0;
          pair_oy[scan_pair] <= (origin_y & {1'b0, mask_y}) != '0;
          if (it_res == RES_W'(LEVELS_LIMIT) && int'(it_comp) + 1 >= int'(job.ncomp)) begin
            search <= SR_SCAN_LAST;
          end
        end

        SR_SCAN_LAST: begin
          pair_ok[grid_pair] <= res_valid;
          search             <= SR_OUTER;
        end

        // smallest row step of the pairs in play, and whether one starts a
        // row at the origin
        SR_OUTER: begin
          step_y     <= min_step(play, pair_ey);
          origin_row <= row_origin != '0;
          play_any   <= play != '0;
          search     <= SR_FIRST_Y;
        end

        SR_FIRST_Y: begin
          pos_y  <= origin_row ? job.ty0 : 32'(next_multiple(job.ty0, step_y));
          search <= SR_ROW;
          if (!play_any) begin
            search     <= outer_more ? SR_OUTER : SR_END;
            outer_res  <= outer_res_up;
            outer_comp <= outer_comp_up;
          end
        end

        SR_ROW: begin
          row_at <= row_next;
          search <= SR_ROW_STEP;
        end

        // smallest column step of the pairs that start this row
        SR_ROW_STEP: begin
          step_x     <= min_step(row_at, pair_ex);
          origin_col <= col_origin != '0;
          search     <= SR_FIRST_X;
        end

        SR_FIRST_X: begin
          pos_x  <= origin_col ? job.tx0 : 32'(next_multiple(job.tx0, step_x));
          search <= SR_POS;
        end

        SR_POS: begin
          at_pos <= col_at;
          search <= SR_PICK;
        end

        SR_PICK: begin
          if (pick_go) begin
            cand_valid     <= 1'b1;
            cand_pair      <= pick;
            cand_x         <= pos_x;
            cand_y         <= pos_y;
            at_pos[pick]   <= 1'b0;
            if (pick_last) begin
              if (next_x < 33'(job.tx1)) begin
                pos_x  <= 32'(next_x);
                search <= SR_POS;
              end else if (next_y < 33'(job.ty1)) begin
                pos_y  <= 32'(next_y);
                search <= SR_ROW;
              end else begin
                search     <= outer_more ? SR_OUTER : SR_END;
                outer_res  <= outer_res_up;
                outer_comp <= outer_comp_up;
              end
            end
          end
        end

        default: ;
      endcase
    end
  end

  // The candidate is taken a clock after advance and refilled a clock after
  // it is taken, because advance comes late from the rate stage's walk and
  // must reach only the state register.
  logic              last_layer;
  logic [COMP_W-1:0] cand_comp;
  logic [ RES_W-1:0] cand_res;

  assign last_layer = single || (it_layer + 1'b1 == job.layers);
  assign cand_take  = cand_valid && ((state == IT_POS_WAIT) ||
                                     (state == IT_PKT_NEXT && positional && last_layer));

  always_comb begin
    cand_comp = '0;
    for (int c = 1; c < int'(COMPS_MAX); c++) begin
      if (int'(cand_pair) >= c * int'(RESOLUTIONS)) cand_comp = COMP_W'(c);
    end
    cand_res = RES_W'(int'(cand_pair) - int'(cand_comp) * int'(RESOLUTIONS));
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start_pre || start_pkt) begin
      res_known <= 1'b0;
      res_comp  <= '0;
      res_res   <= '0;
    end else begin
      res_known <= 1'b1;
      res_comp  <= it_comp;
      res_res   <= it_res;
    end
  end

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
      out_x    <= '0;
      out_y    <= '0;
    end else if (start_pre || start_pkt) begin
      pre      <= start_pre;
      single   <= start_pkt && one_layer;
      it_comp  <= '0;
      it_res   <= '0;
      it_layer <= (start_pkt && one_layer) ? 5'(walk_layer) : '0;
      state    <= start_pre ? IT_PRE_RES : IT_PKT_RES;
      if (start_pkt && positional_start) begin
        state <= IT_POS_SCAN;
      end
    end else begin
      if (cand_take) begin
        it_comp <= cand_comp;
        it_res  <= cand_res;
        out_x   <= cand_x;
        out_y   <= cand_y;
      end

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
          end else if (!res_fresh) begin
            state <= IT_PRE_RES;
          end else if (res_valid) begin
            it_px   <= '0;
            it_py   <= '0;
            it_prec <= '0;
            state   <= IT_READY;
          end else begin
            state <= IT_PRE_NEXT;
          end
        end

        IT_PRE_NEXT: begin
          if (!res_fresh) begin
            state <= IT_PRE_NEXT;
          end else if (res_valid && !last_prec) begin
            it_prec <= it_prec + 1'b1;
            if (it_px + 1'b1 == res.cols) begin
              it_px <= '0;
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
          if (!res_fresh) begin
            state <= IT_PKT_RES;
          end else if (res_valid) begin
            it_px   <= '0;
            it_py   <= '0;
            it_prec <= '0;
            state   <= IT_READY;
          end else begin
            state <= IT_NEXT_CR;
          end
        end

        // layers of a position follow one another
        IT_PKT_NEXT: begin
          if (positional) begin
            if (last_layer) begin
              state <= cand_take ? IT_POS_PX : IT_POS_WAIT;
            end else begin
              it_layer <= it_layer + 1'b1;
              state    <= IT_READY;
            end
          end else if (!res_fresh) begin
            state <= IT_PKT_NEXT;
          end else if (!last_prec) begin
            it_prec <= it_prec + 1'b1;
            if (it_px + 1'b1 == res.cols) begin
              it_px <= '0;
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

        // the scan of the pairs runs in the search
        IT_POS_SCAN: begin
          if (it_res == RES_W'(LEVELS_LIMIT)) begin
            it_res  <= '0;
            it_comp <= it_comp + 1'b1;
            if (int'(it_comp) + 1 >= int'(job.ncomp)) begin
              state <= IT_POS_WAIT;
            end
          end else begin
            it_res <= it_res + 1'b1;
          end
        end

        IT_POS_WAIT: begin
          if (cand_take) begin
            state <= IT_POS_PX;
          end else if (search == SR_END) begin
            state <= IT_DONE;
          end
        end

        // the low bits of the precinct's column and row, made offsets from
        // the first precinct once the pair's grid is read
        IT_POS_PX: begin
          it_px <= pos_px;
          it_py <= pos_py;
          state <= IT_POS_PREC;
        end

        // precinct index: the row product first, then the column
        IT_POS_PREC: begin
          it_px   <= it_px - res.x0;
          it_py   <= it_py - res.y0;
          it_prec <= PREC_W'(TILE_W'(it_py - res.y0)) * PREC_W'(res.cols);
          state   <= IT_POS_INDEX;
        end

        IT_POS_INDEX: begin
          it_prec  <= it_prec + PREC_W'(it_px);
          it_layer <= single ? 5'(walk_layer) : '0;
          state    <= IT_READY;
        end

        default: ;
      endcase
    end
  end

endmodule
