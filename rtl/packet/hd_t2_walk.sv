// =============================================================================
// hd_t2_walk.sv
// Bands and blocks of one precinct in walk order
// =============================================================================

module hd_t2_walk
  import hd_pkg::*;
  import hd_t2_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           flush,
    input  logic                           start,
    input  logic                           with_band,
    input  hd_coder_op_e                   block_op,
    input  logic                           single_band,
    input  logic              [GRID_W-1:0] px,
    input  logic              [GRID_W-1:0] py,
    output logic              [       1:0] sel_band,
    input  hd_band_grid_t                  band,
           hd_t2_walk_if.iter              walk,
    output logic                           done
);

  typedef enum logic [3:0] {
    W_IDLE,
    W_CLIP,
    W_SHAPE,
    W_COLS,
    W_BASE,
    W_BAND,
    W_ROW,
    W_ROW_BASE,
    W_BLOCK,
    W_OFFER,
    W_NEXT,
    W_BAND_END,
    W_DONE
  } state_e;

  state_e               state;
  logic   [ GRID_W-1:0] cell_x0;
  logic   [ GRID_W-1:0] cell_x1;
  logic   [ GRID_W-1:0] cell_y0;
  logic   [ GRID_W-1:0] cell_y1;
  logic   [ GRID_W-1:0] cell_x;
  logic   [ GRID_W-1:0] cell_y;
  logic   [BLOCK_W-1:0] leaf_rows;
  logic   [BLOCK_W-1:0] leaf_cols;
  logic   [BLOCK_W-1:0] leaf_base;
  logic   [BLOCK_W-1:0] row_product;
  logic   [BLOCK_W-1:0] row_k;
  logic   [BLOCK_W-1:0] block_k;
  logic   [GRID_W+15:0] span_x0;
  logic   [GRID_W+15:0] span_x1;
  logic   [GRID_W+15:0] span_y0;
  logic   [GRID_W+15:0] span_y1;
  logic                 last_band;
  logic                 walk_fire;

  assign span_x0     = (GRID_W + 16)'(px) << band.xshift;
  assign span_x1     = (GRID_W + 16)'(px + 1'b1) << band.xshift;
  assign span_y0     = (GRID_W + 16)'(py) << band.yshift;
  assign span_y1     = (GRID_W + 16)'(py + 1'b1) << band.yshift;
  assign last_band   = (sel_band == 2'd2) || single_band;
  assign walk_fire   = walk.valid && walk.ready;
  assign done        = state == W_DONE;

  // ---------------------------------------------------------------------------
  // Walk output
  // ---------------------------------------------------------------------------

  assign walk.valid  = (state == W_BAND) || (state == W_OFFER);
  assign walk.op     = (state == W_BAND) ? COP_BAND : block_op;
  assign walk.width  = CELL_W'(cell_x1 - cell_x0);
  assign walk.height = CELL_W'(cell_y1 - cell_y0);
  assign walk.base   = leaf_base;
  assign walk.block  = block_k;
  assign walk.x      = CELL_W'(cell_x - cell_x0);
  assign walk.y      = CELL_W'(cell_y - cell_y0);

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state       <= W_IDLE;
      sel_band    <= '0;
      cell_x0     <= '0;
      cell_x1     <= '0;
      cell_y0     <= '0;
      cell_y1     <= '0;
      cell_x      <= '0;
      cell_y      <= '0;
      leaf_rows   <= '0;
      leaf_cols   <= '0;
      leaf_base   <= '0;
      row_product <= '0;
      row_k       <= '0;
      block_k     <= '0;
    end else begin
      case (state)
        W_IDLE, W_DONE: begin
          if (start) begin
            sel_band <= '0;
            state    <= W_CLIP;
          end
        end

        W_CLIP: begin
          cell_x0 <= (span_x0 > (GRID_W + 16)'(band.x0)) ? GRID_W'(span_x0) : band.x0;
          cell_y0 <= (span_y0 > (GRID_W + 16)'(band.y0)) ? GRID_W'(span_y0) : band.y0;
          cell_x1 <= (span_x1 < (GRID_W + 16)'(band.x1)) ? GRID_W'(span_x1) : band.x1;
          cell_y1 <= (span_y1 < (GRID_W + 16)'(band.y1)) ? GRID_W'(span_y1) : band.y1;
          state   <= W_SHAPE;
        end

        // The leaves of a precinct-band follow those of the precinct-bands
        // above it and to its left, so each stays inside its band's range.
        W_SHAPE: begin
          leaf_rows <= BLOCK_W'(BLOCK_W'(cell_y0 - band.y0) * BLOCK_W'(band.x1 - band.x0));
          if (cell_x1 <= cell_x0 || cell_y1 <= cell_y0) begin
            state <= W_BAND_END;
          end else begin
            state <= W_COLS;
          end
        end

        W_COLS: begin
          leaf_cols <= BLOCK_W'(BLOCK_W'(cell_x0 - band.x0) * BLOCK_W'(cell_y1 - cell_y0));
          state     <= W_BASE;
        end

        W_BASE: begin
          leaf_base <= band.kbase + leaf_rows + leaf_cols;
          cell_x    <= cell_x0;
          cell_y    <= cell_y0;
          state     <= with_band ? W_BAND : W_ROW;
        end

        W_BAND: begin
          if (walk_fire) begin
            state <= W_ROW;
          end
        end

        // the row product and the row base take a clock each
        W_ROW: begin
          row_product <= BLOCK_W'(BLOCK_W'(cell_y - band.y0) * BLOCK_W'(band.x1 - band.x0));
          state       <= W_ROW_BASE;
        end

        W_ROW_BASE: begin
          row_k <= band.kbase + row_product - BLOCK_W'(band.x0);
          state <= W_BLOCK;
        end

        W_BLOCK: begin
          block_k <= row_k + BLOCK_W'(cell_x);
          state   <= W_OFFER;
        end

        // raster order inside the precinct-band, a block a clock along a row
        W_OFFER: begin
          if (walk_fire) begin
            if (cell_x + 1'b1 < cell_x1) begin
              cell_x  <= cell_x + 1'b1;
              block_k <= block_k + 1'b1;
            end else begin
              state <= W_NEXT;
            end
          end
        end

        W_NEXT: begin
          if (cell_y + 1'b1 < cell_y1) begin
            cell_x <= cell_x0;
            cell_y <= cell_y + 1'b1;
            state  <= W_ROW;
          end else begin
            state <= W_BAND_END;
          end
        end

        W_BAND_END: begin
          if (last_band) begin
            sel_band <= '0;
            state    <= W_DONE;
          end else begin
            sel_band <= sel_band + 1'b1;
            state    <= W_CLIP;
          end
        end

        default: state <= W_IDLE;
      endcase
    end
  end

endmodule
