// =============================================================================
// hd_cbsched_expand.sv
// Turns a ready block row into block descriptors
// =============================================================================

module hd_cbsched_expand
  import hd_pkg::*;
  import hd_geom_pkg::*;
  import hd_cbsched_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // oldest tile with blocks to dispatch
    input hd_ctx_t                 dctx,
    input logic                    tile_open,
    input logic                    tile_reported,
    input logic                    any_waiting,
    input logic      [TBAND_W-1:0] first_waiting,
    input logic      [ ROWS_W-1:0] waiting_row,
    input hd_sband_t               table_rd_data,

    output logic take_row,
    output logic dispatch_pop,

    // one block a clock while emit_ready is high
    input  logic                 emit_ready,
    output logic                 emit,
    output hd_blk_t              emit_blk,
    output logic    [LOAD_W-1:0] emit_samples
);

  typedef enum logic [2:0] {
    EXPAND_IDLE,
    EXPAND_GEOM,
    EXPAND_ROW,
    EXPAND_ROW_BASE,
    EXPAND_ADDRESS,
    EXPAND_BLOCKS
  } expand_state_e;


  expand_state_e                    expand_state;
  hd_ccomp_t                        dcomp;
  logic          [     TBAND_W-1:0] band_number;
  logic          [       RES_W-1:0] band_res;
  hd_band_e                         band_kind;
  logic          [      ROWS_W-1:0] block_row;
  hd_sband_t                        band_entry;
  hd_box_t                          band_box_q;
  logic          [             2:0] xcb_clip;
  logic          [             2:0] ycb_clip;
  logic          [      TILE_W-1:0] across;
  logic          [             6:0] row_height;
  logic          [            31:0] grid_left;
  logic          [      TILE_W-1:0] column;
  logic          [BLOCK_W+TILE_W:0] row_product;
  logic          [             4:0] step;
  logic          [       BLOCK_W:0] block_index;
  logic          [      ADDR_W-1:0] code_offset;
  logic          [      ADDR_W-1:0] table_offset;
  logic          [      ADDR_W-1:0] code_addr;
  logic          [      ADDR_W-1:0] table_addr;
  logic          [            31:0] grid_top;
  logic          [            31:0] row_top;
  logic          [            31:0] row_bottom;
  logic          [            31:0] block_right;
  logic          [            31:0] block_left;
  logic          [             6:0] block_width;

  assign dcomp = dctx.comp[band_number[TBAND_W-1:4]];
  assign band_res = qcd_res(band_number[3:0]);
  assign band_kind = qcd_band(band_number[3:0]);

  assign take_row = (expand_state == EXPAND_IDLE) && tile_open && any_waiting;
  assign dispatch_pop = (expand_state == EXPAND_IDLE) && tile_open && !any_waiting && tile_reported;

  assign grid_top = ((band_box_q.y0 >> ycb_clip) + 32'(block_row)) << ycb_clip;
  assign row_top = max32(band_box_q.y0, grid_top);
  assign row_bottom = cell_end(grid_top, 4'(ycb_clip), band_box_q.y1);
  assign block_left = max32(band_box_q.x0, grid_left);
  assign block_right = cell_end(grid_left, 4'(xcb_clip), band_box_q.x1);
  assign block_width = 7'(block_right - block_left);
  assign emit = (expand_state == EXPAND_BLOCKS) && emit_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      expand_state <= EXPAND_IDLE;
    end else begin
      case (expand_state)
        EXPAND_IDLE: begin
          if (take_row) begin
            band_number  <= first_waiting;
            block_row    <= waiting_row;
            expand_state <= EXPAND_GEOM;
          end
        end

        EXPAND_GEOM: begin
          band_entry   <= table_rd_data;
          band_box_q   <= band_box(dctx.tile, dcomp.levels, band_res, band_kind);
          xcb_clip     <= 3'(cblk_exp(dcomp.xcb, dcomp.precincts[band_res][3:0], band_res));
          ycb_clip     <= 3'(cblk_exp(dcomp.ycb, dcomp.precincts[band_res][7:4], band_res));
          expand_state <= EXPAND_ROW;
        end

        EXPAND_ROW: begin
          row_height   <= 7'(row_bottom - row_top);
          across       <= TILE_W'(cells(band_box_q.x0, band_box_q.x1, 4'(xcb_clip)));
          grid_left    <= (band_box_q.x0 >> xcb_clip) << xcb_clip;
          row_product  <= '0;
          step         <= '0;
          expand_state <= EXPAND_ROW_BASE;
        end

        // block_row * across by shift and add
        EXPAND_ROW_BASE: begin
          if (step == 5'(ROWS_W)) begin
            block_index  <= band_entry.first + (BLOCK_W + 1)'(row_product);
            code_offset  <= '0;
            table_offset <= '0;
            step         <= '0;
            expand_state <= EXPAND_ADDRESS;
          end else begin
            if (block_row[step[3:0]]) begin
              row_product <= row_product + ((BLOCK_W + TILE_W + 1)'(across) << step);
            end
            step <= step + 5'd1;
          end
        end

        // block_index * code_stride and * table_stride
        EXPAND_ADDRESS: begin
          if (step == 5'(BLOCK_W + 1)) begin
            code_addr    <= dctx.code_base + code_offset;
            table_addr   <= dctx.table_base + table_offset;
            column       <= '0;
            expand_state <= EXPAND_BLOCKS;
          end else begin
            if (block_index[step[3:0]]) begin
              code_offset  <= code_offset + (ADDR_W'(dctx.code_stride) << step);
              table_offset <= table_offset + (ADDR_W'(dctx.table_stride) << step);
            end
            step <= step + 5'd1;
          end
        end

        EXPAND_BLOCKS: begin
          if (emit) begin
            column      <= column + 1'b1;
            grid_left   <= grid_left + (32'd1 << xcb_clip);
            block_index <= block_index + 1'b1;
            code_addr   <= code_addr + ADDR_W'(dctx.code_stride);
            table_addr  <= table_addr + ADDR_W'(dctx.table_stride);
            if (column == across - 1'b1) begin
              expand_state <= EXPAND_IDLE;
            end
          end
        end

        default: expand_state <= EXPAND_IDLE;
      endcase
    end
  end

  always_comb begin
    emit_blk              = '0;
    emit_blk.slot         = dctx.tok.slot;
    emit_blk.seq          = dctx.tok.seq;
    emit_blk.index        = BLOCK_W'(block_index);
    emit_blk.comp         = band_number[TBAND_W-1:4];
    emit_blk.res          = band_res;
    emit_blk.band         = band_kind;
    emit_blk.width        = block_width;
    emit_blk.height       = row_height;
    emit_blk.xcb          = xcb_clip;
    emit_blk.mb           = band_entry.mb;
    emit_blk.roi_shift    = dcomp.roi_shift;
    emit_blk.style        = dcomp.style;
    emit_blk.irreversible = dcomp.irreversible;
    emit_blk.log_weight   = band_entry.log_weight;
    emit_blk.coef_addr    = dctx.coef_base + (ADDR_W'(block_index) << dctx.coef_shift);
    emit_blk.code_addr    = code_addr;
    emit_blk.code_area    = dctx.code_stride;
    emit_blk.table_addr   = table_addr;
  end

  assign emit_samples = LOAD_W'(block_width * row_height);

endmodule
