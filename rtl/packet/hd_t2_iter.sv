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

  typedef enum logic [3:0] {
    IT_IDLE,
    IT_PRE_RES,
    IT_PRE_NEXT,
    IT_PKT_RES,
    IT_PKT_NEXT,
    IT_NEXT_CR,
    IT_POS_CHECK,
    IT_POS_PREC,
    IT_POS_INDEX,
    IT_POS_NEXT,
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

  logic [      31:0] pos_x;
  logic [      31:0] pos_y;
  logic [       4:0] step_x;
  logic [       4:0] step_y;
  logic [       4:0] job_step_x;
  logic [       4:0] job_step_y;
  logic [      31:0] next_x;
  logic [      31:0] next_y;
  logic [       2:0] down;
  logic [       3:0] pos_ppx;
  logic [       3:0] pos_ppy;
  logic [       4:0] exp_x;
  logic [       4:0] exp_y;
  logic [      31:0] mask_x;
  logic [      31:0] mask_y;
  logic [      31:0] origin_x;
  logic [      31:0] origin_y;
  logic              start_x;
  logic              start_y;
  logic [GRID_W-1:0] pos_px;
  logic [GRID_W-1:0] pos_py;


  // Smallest precinct step on the reference grid over the tile, reduced as
  // a tree because a chain over every component and resolution is too slow.
  localparam int unsigned STEP_LEAVES = 32;

  logic [STEP_LEAVES-1:0][4:0] step_tree_x;
  logic [STEP_LEAVES-1:0][4:0] step_tree_y;

  always_comb begin
    step_tree_x = '1;
    step_tree_y = '1;
    for (int c = 0; c < int'(COMPS_MAX); c++) begin
      for (int r = 0; r < int'(RESOLUTIONS); r++) begin
        if (c < int'(job.ncomp) && r <= int'(job.comp[c].levels)) begin
          step_tree_x[c*RESOLUTIONS+r] = 5'(job.comp[c].precincts[r][3:0]) +
                                         5'(job.comp[c].levels) - 5'(r);
          step_tree_y[c*RESOLUTIONS+r] = 5'(job.comp[c].precincts[r][7:4]) +
                                         5'(job.comp[c].levels) - 5'(r);
        end
      end
    end
    for (int width = STEP_LEAVES / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        step_tree_x[i] = (step_tree_x[2*i+1] < step_tree_x[2*i]) ? step_tree_x[2*i+1] :
                         step_tree_x[2*i];
        step_tree_y[i] = (step_tree_y[2*i+1] < step_tree_y[2*i]) ? step_tree_y[2*i+1] :
                         step_tree_y[2*i];
      end
    end
    job_step_x = step_tree_x[0];
    job_step_y = step_tree_y[0];
  end

  // The minimum spans every component and resolution, so it is registered
  // to keep it off the position update path. The job is held for the whole
  // walk, and the first position step comes clocks after it is loaded.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_x <= '0;
      step_y <= '0;
    end else begin
      step_x <= job_step_x;
      step_y <= job_step_y;
    end
  end

  // After the origin a position moves to the next multiple of the step.
  assign next_x = ((pos_x >> step_x) + 32'd1) << step_x;
  assign next_y = ((pos_y >> step_y) + 32'd1) << step_y;
  assign down = job.comp[it_comp].levels - it_res;
  assign pos_ppx = job.comp[it_comp].precincts[it_res][3:0];
  assign pos_ppy = job.comp[it_comp].precincts[it_res][7:4];
  assign exp_x = 5'(pos_ppx) + 5'(down);
  assign exp_y = 5'(pos_ppy) + 5'(down);
  assign mask_x = (32'd1 << exp_x) - 32'd1;
  assign mask_y = (32'd1 << exp_y) - 32'd1;
  assign origin_x = ((job.tx0 + (32'd1 << down) - 32'd1) >> down) << down;
  assign origin_y = ((job.ty0 + (32'd1 << down) - 32'd1) >> down) << down;
  assign start_x = ((pos_x & mask_x) == '0) || ((pos_x == job.tx0) && ((origin_x & mask_x) != '0));
  assign start_y = ((pos_y & mask_y) == '0) || ((pos_y == job.ty0) && ((origin_y & mask_y) != '0));
  assign pos_px = GRID_W'(((pos_x + (32'd1 << down) - 32'd1) >> down) >> pos_ppx);
  assign pos_py = GRID_W'(((pos_y + (32'd1 << down) - 32'd1) >> down) >> pos_ppy);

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
    end else if (start_pre || start_pkt) begin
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
        state <= IT_POS_CHECK;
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
              state <= IT_POS_NEXT;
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

        IT_POS_CHECK: begin
          if (res_valid && start_x && start_y) begin
            it_px <= pos_px;
            it_py <= pos_py;
            state <= IT_POS_PREC;
          end else begin
            state <= IT_POS_NEXT;
          end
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

        // RPCL: r, y, x, c; PCRL: y, x, c, r; CPRL: c, y, x, r
        IT_POS_NEXT: begin
          state <= IT_POS_CHECK;
          case (job.prog)
            PROG_RPCL: begin
              if (int'(it_comp) + 1 < int'(job.ncomp)) begin
                it_comp <= it_comp + 1'b1;
              end else begin
                it_comp <= '0;
                if (next_x < job.tx1) begin
                  pos_x <= next_x;
                end else begin
                  pos_x <= job.tx0;
                  if (next_y < job.ty1) begin
                    pos_y <= next_y;
                  end else begin
                    pos_y <= job.ty0;
                    if (it_res == res_max) begin
                      state <= IT_DONE;
                    end
                    it_res <= it_res + 1'b1;
                  end
                end
              end
            end
            PROG_PCRL: begin
              if (it_res != res_max) begin
                it_res <= it_res + 1'b1;
              end else begin
                it_res <= '0;
                if (int'(it_comp) + 1 < int'(job.ncomp)) begin
                  it_comp <= it_comp + 1'b1;
                end else begin
                  it_comp <= '0;
                  if (next_x < job.tx1) begin
                    pos_x <= next_x;
                  end else begin
                    pos_x <= job.tx0;
                    if (next_y < job.ty1) begin
                      pos_y <= next_y;
                    end else begin
                      state <= IT_DONE;
                    end
                  end
                end
              end
            end
            default: begin
              if (it_res != res_max) begin
                it_res <= it_res + 1'b1;
              end else begin
                it_res <= '0;
                if (next_x < job.tx1) begin
                  pos_x <= next_x;
                end else begin
                  pos_x <= job.tx0;
                  if (next_y < job.ty1) begin
                    pos_y <= next_y;
                  end else begin
                    pos_y <= job.ty0;
                    if (int'(it_comp) + 1 == int'(job.ncomp)) begin
                      state <= IT_DONE;
                    end
                    it_comp <= it_comp + 1'b1;
                  end
                end
              end
            end
          endcase
        end

        default: ;
      endcase
    end
  end

endmodule
