// =============================================================================
// hd_t2_geom.sv
// Band and precinct grids of a tile
// =============================================================================

module hd_t2_geom
  import hd_pkg::*;
  import hd_geom_pkg::*;
  import hd_t2_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       flush,
    input  logic                       start,
    // the geometry uses only the tile box and coding fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  hd_job_t                    job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       ready,
    input  logic          [COMP_W-1:0] sel_comp,
    input  logic          [ RES_W-1:0] sel_res,
    input  logic          [       1:0] sel_band,
    output hd_band_grid_t              band,
    output hd_res_grid_t               res
);

  localparam int unsigned RESOLUTIONS = LEVELS_LIMIT + 1;
  localparam int unsigned BAND_W = $clog2(BANDS_MAX);
  localparam int unsigned ENTRIES = COMPS_MAX * BANDS_MAX;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);

  typedef struct packed {
    hd_band_grid_t band;
    hd_res_grid_t  res;
  } entry_t;

  logic [COMP_W-1:0] comp;
  logic [ RES_W-1:0] level_res;
  logic [       1:0] slot;
  logic              running;
  logic              filled;
  logic [ BLOCK_W:0] kbase;

  // Bands of a component in order LL, then HL, LH and HH of each level, so
  // the table holds no empty slots at resolution 0. Slot 3 reads slot 0,
  // because res must not depend on sel_band.
  function automatic logic [ENTRY_W-1:0] entry_of(input logic [COMP_W-1:0] entry_comp,
                                                  input logic [RES_W-1:0] entry_res,
                                                  input logic [1:0] entry_slot);
    logic [BAND_W-1:0] slot_index;
    logic [BAND_W-1:0] index;
    slot_index = (entry_slot == 2'd3) ? '0 : BAND_W'(entry_slot);
    index = '0;
    if (entry_res != '0) begin
      index = BAND_W'(entry_res) * BAND_W'(3) + slot_index - BAND_W'(2);
    end
    return ENTRY_W'(entry_comp) * ENTRY_W'(BANDS_MAX) + ENTRY_W'(index);
  endfunction

  // ---------------------------------------------------------------------------
  // Band bounds
  // ---------------------------------------------------------------------------

  // ceil((t - xob * 2^(nb-1)) / 2^nb) computed as one biased shift, because
  // the difference goes negative for a tile edge below 2^(nb-1).
  function automatic logic [31:0] band_edge(input logic [31:0] edge_value, input logic [4:0] nb,
                                            input logic offset);
    logic [32:0] bias;
    bias = (33'd1 << nb) - 33'd1;
    if (offset) begin
      bias = bias - (33'd1 << (nb - 5'd1));
    end
    return 32'((33'(edge_value) + bias) >> nb);
  endfunction

  function automatic hd_box_t band_bounds_of(input hd_box_t tile_bounds, input logic [2:0] levels,
                                             input logic [2:0] level, input hd_band_e kind);
    hd_box_t       box;
    logic    [4:0] nb;
    logic          xob;
    logic          yob;
    nb     = (level == 3'd0) ? 5'(levels) : 5'(levels) - 5'(level) + 5'd1;
    xob    = (kind == BAND_HL) || (kind == BAND_HH);
    yob    = (kind == BAND_LH) || (kind == BAND_HH);
    box.x0 = band_edge(tile_bounds.x0, nb, xob);
    box.y0 = band_edge(tile_bounds.y0, nb, yob);
    box.x1 = band_edge(tile_bounds.x1, nb, xob);
    box.y1 = band_edge(tile_bounds.y1, nb, yob);
    return box;
  endfunction

  // ---------------------------------------------------------------------------
  // One band a clock
  // ---------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  hd_comp_cfg_t                 cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  hd_box_t                      tile;
  hd_box_t                      res_bounds;
  hd_box_t                      band_bounds;
  hd_band_e                     band_kind;
  logic          [         3:0] ppx;
  logic          [         3:0] ppy;
  logic          [         3:0] band_ppx;
  logic          [         3:0] band_ppy;
  logic          [         3:0] xcb;
  logic          [         3:0] ycb;
  logic                         valid_band;
  hd_band_grid_t                grid;
  // the block index is set as the entry is written
  /* verilator lint_off UNUSEDSIGNAL */
  hd_band_grid_t                grid_q;
  /* verilator lint_on UNUSEDSIGNAL */
  hd_res_grid_t                 res_grid_q;
  hd_box_t                      band_q;
  hd_box_t                      res_q;
  logic          [         3:0] xcb_q;
  logic          [         3:0] ycb_q;
  logic          [         3:0] ppx_q;
  logic          [         3:0] ppy_q;
  logic          [         3:0] xshift_q;
  logic          [         3:0] yshift_q;
  logic                         band_ok_q;
  logic                         res_ok_q;
  hd_res_grid_t                 res_grid;
  logic          [        31:0] band_x0;
  logic          [        31:0] band_y0;
  logic          [        31:0] prec_x0;
  logic          [        31:0] prec_y0;
  logic          [  TILE_W-1:0] band_cols;
  logic          [  TILE_W-1:0] band_rows;
  // a tile holds at most BLOCKS_MAX blocks, so the upper bits stay zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [  PREC_W-1:0] area;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [   BLOCK_W:0] area_blocks;

  // Entries pass three stages, one entry a clock: bounds, grids, then area
  // and table write. Each stage carries the entry's place in the table.
  logic                         s1_valid;
  logic          [  COMP_W-1:0] s1_comp;
  logic          [   RES_W-1:0] s1_res;
  logic          [         1:0] s1_slot;
  logic                         s2_valid;
  logic          [  COMP_W-1:0] s2_comp;
  logic          [   RES_W-1:0] s2_res;
  logic          [         1:0] s2_slot;
  logic                         last_entry;

  assign area_blocks = area[BLOCK_W:0];

  assign cfg = job.comp[comp];
  assign tile = '{x0: job.tx0, y0: job.ty0, x1: job.tx1, y1: job.ty1};
  assign band_kind = (level_res == '0) ? BAND_LL : hd_band_e'(slot + 2'd1);
  assign res_bounds = res_box(tile, cfg.levels, level_res);
  assign band_bounds = band_bounds_of(tile, cfg.levels, level_res, band_kind);
  assign ppx = cfg.precincts[level_res][3:0];
  assign ppy = cfg.precincts[level_res][7:4];
  assign band_ppx = (level_res == '0) ? ppx : ppx - 4'd1;
  assign band_ppy = (level_res == '0) ? ppy : ppy - 4'd1;
  assign xcb = cblk_exp(cfg.xcb, ppx, level_res);
  assign ycb = cblk_exp(cfg.ycb, ppy, level_res);
  assign valid_band = (int'(comp) < int'(job.ncomp)) && (level_res <= cfg.levels) &&
                      ((level_res != '0) || (slot == '0)) && !box_empty(
      band_bounds
  );
  // the scan ends with the last band of the tile's last component
  assign last_entry = ((slot == 2'd2) || (level_res == '0)) &&
                      (level_res == RES_W'(RESOLUTIONS - 1)) &&
                      ((comp == COMP_W'(COMPS_MAX - 1)) || (int'(comp) + 1 >= int'(job.ncomp)));

  always_ff @(posedge clk) begin
    band_q <= band_bounds;
    res_q <= res_bounds;
    xcb_q <= xcb;
    ycb_q <= ycb;
    ppx_q <= ppx;
    ppy_q <= ppy;
    xshift_q <= band_ppx - xcb;
    yshift_q <= band_ppy - ycb;
    band_ok_q <= valid_band;
    res_ok_q <= (int'(comp) < int'(job.ncomp)) && (level_res <= cfg.levels) && !box_empty(
        res_bounds
    );
    grid_q     <= grid;
    res_grid_q <= res_grid;
  end

  // Counts are differences of 32-bit cells, taken in their low bits because
  // a tile is at most TILE_MAX wide. Block cells start at the first precinct.
  always_comb begin
    band_x0     = band_q.x0 >> xcb_q;
    band_y0     = band_q.y0 >> ycb_q;
    prec_x0     = res_q.x0 >> ppx_q;
    prec_y0     = res_q.y0 >> ppy_q;
    band_cols   = band_ok_q ? TILE_W'(ceil_shift(band_q.x1, 5'(xcb_q)) - band_x0) : '0;
    band_rows   = band_ok_q ? TILE_W'(ceil_shift(band_q.y1, 5'(ycb_q)) - band_y0) : '0;

    grid.x0     = GRID_W'(band_x0) - GRID_W'(prec_x0 << xshift_q);
    grid.y0     = GRID_W'(band_y0) - GRID_W'(prec_y0 << yshift_q);
    grid.x1     = grid.x0 + GRID_W'(band_cols);
    grid.y1     = grid.y0 + GRID_W'(band_rows);
    grid.xshift = xshift_q;
    grid.yshift = yshift_q;
    grid.kbase  = '0;
    area        = PREC_W'(grid_q.x1 - grid_q.x0) * PREC_W'(grid_q.y1 - grid_q.y0);

    res_grid.x0 = TILE_W'(prec_x0);
    res_grid.y0 = TILE_W'(prec_y0);
    if (res_ok_q) begin
      res_grid.cols = TILE_W'(ceil_shift(res_q.x1, 5'(ppx_q)) - prec_x0);
      res_grid.rows = TILE_W'(ceil_shift(res_q.y1, 5'(ppy_q)) - prec_y0);
    end else begin
      res_grid.cols = '0;
      res_grid.rows = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      running   <= 1'b0;
      filled    <= 1'b0;
      ready     <= 1'b0;
      comp      <= '0;
      level_res <= '0;
      slot      <= '0;
      kbase     <= '0;
      s1_valid  <= 1'b0;
      s1_comp   <= '0;
      s1_res    <= '0;
      s1_slot   <= '0;
      s2_valid  <= 1'b0;
      s2_comp   <= '0;
      s2_res    <= '0;
      s2_slot   <= '0;
    end else if (start) begin
      running   <= 1'b1;
      filled    <= 1'b0;
      ready     <= 1'b0;
      comp      <= '0;
      level_res <= '0;
      slot      <= '0;
      kbase     <= '0;
      s1_valid  <= 1'b0;
      s2_valid  <= 1'b0;
    end else begin
      // bounds of the entry in hand
      s1_valid <= running;
      s1_comp  <= comp;
      s1_res   <= level_res;
      s1_slot  <= slot;
      s2_valid <= s1_valid;
      s2_comp  <= s1_comp;
      s2_res   <= s1_res;
      s2_slot  <= s1_slot;

      if (running) begin
        // LL only at resolution 0
        if (last_entry) begin
          running <= 1'b0;
        end else if (slot == 2'd2 || level_res == '0) begin
          slot <= '0;
          if (level_res == RES_W'(RESOLUTIONS - 1)) begin
            level_res <= '0;
            comp      <= comp + 1'b1;
          end else begin
            level_res <= level_res + 1'b1;
          end
        end else begin
          slot <= slot + 1'b1;
        end
      end

      // The first read after the fill leaves the table a clock after its
      // last write, so ready waits for it.
      if (s2_valid) begin
        kbase <= kbase + area_blocks;
        if (!s1_valid) begin
          filled <= 1'b1;
        end
      end
      if (filled) begin
        ready <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Table
  // ---------------------------------------------------------------------------

  // The block index of each band follows the bands before it. Every band
  // entry carries its resolution's precinct grid, so one read gives both.
  entry_t               write_entry;
  entry_t               read_entry;
  logic   [ENTRY_W-1:0] table_addr;

  assign write_entry = '{
          band: '{
              x0: grid_q.x0,
              y0: grid_q.y0,
              x1: grid_q.x1,
              y1: grid_q.y1,
              xshift: grid_q.xshift,
              yshift: grid_q.yshift,
              kbase: BLOCK_W'(kbase)
          },
          res: res_grid_q
      };
  assign table_addr = s2_valid ? entry_of(s2_comp, s2_res, s2_slot) :
                                 entry_of(sel_comp, sel_res, sel_band);

  hd_ram_1p #(
      .WIDTH ($bits(entry_t)),
      .DEPTH (ENTRIES),
      .MASKED(1'b0)
  ) u_table (
      .clk  (clk),
      .en   (1'b1),
      .we   (s2_valid),
      .addr (table_addr),
      .wdata(write_entry),
      .wmask('1),
      .rdata(read_entry)
  );

  assign band = read_entry.band;
  assign res  = read_entry.res;

endmodule
