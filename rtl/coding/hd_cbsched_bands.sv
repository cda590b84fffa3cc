// =============================================================================
// hd_cbsched_bands.sv
// First block index, Mb and weight of every band
// =============================================================================

module hd_cbsched_bands
  import hd_pkg::*;
  import hd_geom_pkg::*;
  import hd_dist_tables_pkg::*;
  import hd_cbsched_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic    start,
    // The descriptor also holds fields for the other stages.
    /* verilator lint_off UNUSEDSIGNAL */
    input hd_job_t job,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                    busy,
    output logic                    entry_valid,
    output logic      [TBAND_W-1:0] entry_index,
    output hd_sband_t               entry
);

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_BOX,
    WALK_CELLS,
    WALK_MULTIPLY,
    WALK_WRITE
  } walk_state_e;

  walk_state_e                     state;
  logic         [     TBAND_W-1:0] index;
  logic         [       BLOCK_W:0] running;
  hd_box_t                         box;
  logic                            present;
  logic         [             3:0] xcb_clip;
  logic         [             3:0] ycb_clip;
  logic         [      TILE_W-1:0] across;
  logic         [      TILE_W-1:0] down;
  logic         [BLOCK_W+TILE_W:0] product;
  logic         [             3:0] step;

  // ---------------------------------------------------------------------------
  // Band fields
  // ---------------------------------------------------------------------------

  logic         [      COMP_W-1:0] comp;
  logic         [             3:0] band_number;
  logic         [       RES_W-1:0] res;
  hd_band_e                        band;
  /* verilator lint_off UNUSEDSIGNAL */
  hd_comp_cfg_t                    cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [             7:0] precinct_byte;
  logic         [             4:0] exponent;
  logic         [             7:0] mantissa;
  logic         [             2:0] level;
  logic         [             1:0] band_gain;
  logic                            rct_gain;
  logic         [     PLANE_W-1:0] mb;
  logic signed  [      LOGW_W-1:0] log_weight;

  assign comp          = index[TBAND_W-1:4];
  assign band_number   = index[3:0];
  assign res           = qcd_res(band_number);
  assign band          = qcd_band(band_number);
  assign cfg           = job.comp[comp];
  assign precinct_byte = cfg.precincts[res];
  assign exponent      = cfg.steps[band_number][15:11];
  assign mantissa      = cfg.steps[band_number][10:3];
  assign level         = (res == '0) ? cfg.levels : cfg.levels - res + 3'd1;
  assign band_gain     = (band == BAND_LL) ? 2'd0 : (band == BAND_HH) ? 2'd2 : 2'd1;
  assign rct_gain      = job.mct && !cfg.irreversible && (comp == 2'd1 || comp == 2'd2);

  always_comb begin
    if (cfg.irreversible) begin
      mb = PLANE_W'(cfg.guard) + PLANE_W'(exponent) - PLANE_W'(1);
      log_weight = WL97[level][band]
                 + LOGW_W'(2 * (256 * (32'(cfg.precision) - 32'(exponent)) + 32'(LT[mantissa])));
    end else begin
      mb         = PLANE_W'(cfg.guard) + PLANE_W'(cfg.precision) + PLANE_W'(rct_gain)
                 + PLANE_W'(band_gain) - PLANE_W'(1);
      log_weight = WL[level][band];
    end
  end

  assign busy = (state != WALK_IDLE);

  // ---------------------------------------------------------------------------
  // Walk over every band of the tile
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state       <= WALK_IDLE;
      index       <= '0;
      running     <= '0;
      entry_valid <= 1'b0;
    end else begin
      entry_valid <= 1'b0;
      case (state)
        WALK_IDLE: begin
          if (start) begin
            state   <= WALK_BOX;
            index   <= '0;
            running <= '0;
          end
        end

        WALK_BOX: begin
          present  <= (3'(comp) < job.ncomp) && (res <= cfg.levels);
          box      <= band_box('{job.tx0, job.ty0, job.tx1, job.ty1}, cfg.levels, res, band);
          xcb_clip <= cblk_exp(cfg.xcb, precinct_byte[3:0], res);
          ycb_clip <= cblk_exp(cfg.ycb, precinct_byte[7:4], res);
          state    <= WALK_CELLS;
        end

        WALK_CELLS: begin
          if (!present || box_empty(box)) begin
            across <= '0;
            down   <= '0;
          end else begin
            across <= TILE_W'(cells(box.x0, box.x1, xcb_clip));
            down   <= TILE_W'(cells(box.y0, box.y1, ycb_clip));
          end
          product <= '0;
          step    <= '0;
          state   <= WALK_MULTIPLY;
        end

        WALK_MULTIPLY: begin
          if (down[step]) begin
            product <= product + ((BLOCK_W + TILE_W + 1)'(across) << step);
          end
          step <= step + 4'd1;
          if (step == 4'(TILE_W - 1)) begin
            state <= WALK_WRITE;
          end
        end

        WALK_WRITE: begin
          entry_valid      <= 1'b1;
          entry_index      <= index;
          entry.first      <= running;
          entry.mb         <= mb;
          entry.log_weight <= log_weight;
          running          <= running + (BLOCK_W + 1)'(product);
          index            <= index + 1'b1;
          state            <= (index == TBAND_W'(TILE_BANDS - 1)) ? WALK_IDLE : WALK_BOX;
        end

        default: state <= WALK_IDLE;
      endcase
    end
  end

endmodule
