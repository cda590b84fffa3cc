// =============================================================================
// hd_ctrl_bands.sv
// Band walk for block, plane and node counts
// =============================================================================

module hd_ctrl_bands
  import hd_pkg::*;
  import hd_geom_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Only the component fields and the component count are read
    /* verilator lint_off UNUSEDSIGNAL */
    input hd_job_t job,
    /* verilator lint_on UNUSEDSIGNAL */
    input hd_box_t tile,
    input logic    rct,

    input logic clear,
    input logic walk_run,
    input logic node_restart,
    input logic node_start,
    input logic node_collect,

    output logic                      walk_last,
    output logic                      pipe_busy,
    output logic                      nodes_busy,
    output logic                      plane_fail,
    output logic                      step_fail,
    output logic [         13:0]      block_sum,
    output logic [          8:0]      p_max,
    output logic [COMPS_MAX-1:0][6:0] comp_mb_max,
    output logic [         15:0]      node_sum
);

  // ---------------------------------------------------------------------------
  // Band bounds
  // ---------------------------------------------------------------------------

  // An edge below the band offset would wrap in unsigned arithmetic. Its
  // quotient lies in (-1, 0], so it is clamped to zero instead.
  function automatic logic [31:0] band_edge(input logic [31:0] edge_value,
                                            input logic [31:0] offset, input logic [4:0] shift);
    if (edge_value < offset) begin
      return '0;
    end
    return ceil_shift(edge_value - offset, shift);
  endfunction

  function automatic hd_box_t band_bounds(input hd_box_t bounds, input logic [2:0] levels,
                                          input logic [2:0] res, input hd_band_e band);
    hd_box_t        box;
    logic    [ 4:0] nb;
    logic    [31:0] x_offset;
    logic    [31:0] y_offset;
    nb       = (res == 3'd0) ? 5'(levels) : 5'(levels) - 5'(res) + 5'd1;
    x_offset = (band == BAND_HL || band == BAND_HH) ? (32'd1 << (nb - 5'd1)) : 32'd0;
    y_offset = (band == BAND_LH || band == BAND_HH) ? (32'd1 << (nb - 5'd1)) : 32'd0;
    box.x0   = band_edge(bounds.x0, x_offset, nb);
    box.y0   = band_edge(bounds.y0, y_offset, nb);
    box.x1   = band_edge(bounds.x1, x_offset, nb);
    box.y1   = band_edge(bounds.y1, y_offset, nb);
    return box;
  endfunction

  // ---------------------------------------------------------------------------
  // Walk over components, resolutions and bands
  // ---------------------------------------------------------------------------

  logic         [COMP_W-1:0] walk_comp;
  logic         [ RES_W-1:0] walk_res;
  hd_band_e                  walk_band;
  logic         [       3:0] walk_index;
  logic                      walk_valid;
  logic         [       2:0] walk_levels;
  logic                      comp_end;

  // Source, style and step fields of the walked component are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  hd_comp_cfg_t              walk_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  hd_box_t                   walk_box;
  logic         [       3:0] walk_xcb;
  logic         [       3:0] walk_ycb;
  logic         [       6:0] walk_mb;
  logic                      walk_step_bad;
  logic         [       4:0] walk_eps;

  assign walk_cfg = job.comp[walk_comp];

  // Counts above the limits are refused earlier, and clamped so the walk ends
  assign walk_levels = (walk_cfg.levels > 3'(LEVELS_LIMIT)) ? 3'(LEVELS_LIMIT) : walk_cfg.levels;
  assign comp_end = (walk_res == 3'd0 && walk_levels == 3'd0) ||
      (walk_band == BAND_HH && walk_res == walk_levels);
  assign walk_last = comp_end &&
      (walk_comp == COMP_W'(COMPS_MAX - 1) || 3'(walk_comp) + 3'd1 >= job.ncomp);

  // Exponent and magnitude bits of the band
  always_comb begin
    logic [1:0] gain;
    logic [4:0] precision;
    precision = walk_cfg.precision;
    gain      = (walk_band == BAND_LL) ? 2'd0 : (walk_band == BAND_HH) ? 2'd2 : 2'd1;
    if (walk_cfg.irreversible) begin
      walk_eps = walk_cfg.steps[walk_index][15:11];
    end else begin
      walk_eps = precision + 5'(gain) + 5'(rct && (walk_comp == 2'd1 || walk_comp == 2'd2));
    end
    walk_mb       = 7'(walk_cfg.guard) + 7'(walk_eps) - 7'd1;
    walk_step_bad = walk_cfg.irreversible && (6'(walk_eps) > 6'(precision) + 6'd16);
  end

  assign walk_box = band_bounds(tile, walk_levels, walk_res, walk_band);
  assign walk_xcb = cblk_exp(walk_cfg.xcb, walk_cfg.precincts[walk_res][3:0], walk_res);
  assign walk_ycb = cblk_exp(walk_cfg.ycb, walk_cfg.precincts[walk_res][7:4], walk_res);

  logic walk_step;

  assign walk_step = walk_run || (node_collect && !nodes_busy);

  always_ff @(posedge clk) begin
    if (clear || node_restart) begin
      walk_comp  <= '0;
      walk_res   <= '0;
      walk_band  <= BAND_LL;
      walk_index <= '0;
    end else if (walk_step) begin
      if (walk_last) begin
        walk_comp <= walk_comp;
      end else if (comp_end) begin
        walk_comp  <= walk_comp + 2'd1;
        walk_res   <= '0;
        walk_band  <= BAND_LL;
        walk_index <= '0;
      end else if (walk_band == BAND_HH || walk_res == 3'd0) begin
        walk_res   <= walk_res + 3'd1;
        walk_band  <= BAND_HL;
        walk_index <= walk_index + 4'd1;
      end else begin
        walk_band  <= hd_band_e'(walk_band + 2'd1);
        walk_index <= walk_index + 4'd1;
      end
    end
  end

  assign walk_valid = walk_run;

  // ---------------------------------------------------------------------------
  // Block pipeline
  // ---------------------------------------------------------------------------

  // Stage 1: block exponents and band bounds
  logic                 s1_valid;
  hd_box_t              s1_box;
  logic    [       3:0] s1_xcb;
  logic    [       3:0] s1_ycb;
  logic    [       6:0] s1_mb;
  logic    [       7:0] s1_shift;
  logic    [COMP_W-1:0] s1_comp;
  logic                 s1_step_bad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= walk_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_box      <= walk_box;
    s1_xcb      <= walk_xcb;
    s1_ycb      <= walk_ycb;
    s1_mb       <= walk_mb;
    s1_shift    <= walk_cfg.roi_shift;
    s1_comp     <= walk_comp;
    s1_step_bad <= walk_step_bad;
  end

  // Stage 2: block grid of the band
  localparam int unsigned GRID_W = 13;

  function automatic logic [GRID_W-1:0] saturate(input logic [31:0] value);
    return (value > 32'((1 << GRID_W) - 1)) ? '1 : GRID_W'(value);
  endfunction

  logic              s2_valid;
  logic [GRID_W-1:0] s2_cols;
  logic [GRID_W-1:0] s2_rows;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_cols <= saturate(cells(s1_box.x0, s1_box.x1, s1_xcb));
    s2_rows <= saturate(cells(s1_box.y0, s1_box.y1, s1_ycb));
  end

  // Stage 3: block count, planes
  localparam int unsigned COUNT_LIMIT = 16383;

  logic [2*GRID_W-1:0] band_blocks;

  assign band_blocks = s2_cols * s2_rows;

  always_ff @(posedge clk) begin
    if (clear) begin
      block_sum <= '0;
    end else if (s2_valid) begin
      if (27'(block_sum) + 27'(band_blocks) > 27'(COUNT_LIMIT)) begin
        block_sum <= 14'(COUNT_LIMIT);
      end else begin
        block_sum <= block_sum + 14'(band_blocks);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      p_max       <= '0;
      comp_mb_max <= '0;
    end else if (s1_valid) begin
      if (9'(s1_mb) + 9'(s1_shift) > p_max) begin
        p_max <= 9'(s1_mb) + 9'(s1_shift);
      end
      if (s1_mb > comp_mb_max[s1_comp]) begin
        comp_mb_max[s1_comp] <= s1_mb;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tag-tree nodes, one band at a time
  // ---------------------------------------------------------------------------

  logic [15:0] band_nodes;
  logic [ 3:0] walk_x_precinct;
  logic [ 3:0] walk_y_precinct;

  assign walk_x_precinct = (walk_res == 3'd0) ? walk_cfg.precincts[walk_res][3:0] :
      walk_cfg.precincts[walk_res][3:0] - 4'd1;
  assign walk_y_precinct = (walk_res == 3'd0) ? walk_cfg.precincts[walk_res][7:4] :
      walk_cfg.precincts[walk_res][7:4] - 4'd1;

  hd_ctrl_nodes u_nodes (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (node_start),
      .band      (walk_box),
      .xcb       (walk_xcb),
      .ycb       (walk_ycb),
      .x_precinct(walk_x_precinct),
      .y_precinct(walk_y_precinct),
      .busy      (nodes_busy),
      .nodes     (band_nodes)
  );

  always_ff @(posedge clk) begin
    if (node_restart) begin
      node_sum <= '0;
    end else if (node_collect && !nodes_busy) begin
      node_sum <= (17'(node_sum) + 17'(band_nodes) > 17'hFFFF) ? 16'hFFFF : node_sum + band_nodes;
    end
  end

  // ---------------------------------------------------------------------------
  // Per-band rules
  // ---------------------------------------------------------------------------

  assign pipe_busy  = s1_valid || s2_valid;
  assign plane_fail = s1_valid && (s1_mb > 7'(MAG_W) || 9'(s1_mb) + 9'(s1_shift) > 9'(PLANES_MAX));
  assign step_fail  = s1_valid && s1_step_bad;

endmodule
