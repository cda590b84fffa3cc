// =============================================================================
// hd_ctrl_check_equiv.sv
// Miter of hd_ctrl_check against mutant M38
// =============================================================================

module hd_ctrl_check_equiv
  import hd_pkg::*;
  import hd_geom_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 cancel,
    input logic                 start,
    input hd_job_t              job,
    input logic    [ADDR_W-1:0] work_base,
    input logic    [      31:0] slot_size,
    input logic                 commit
);

  // ---------------------------------------------------------------------------
  // Both copies
  // ---------------------------------------------------------------------------

  logic                    gold_done;
  hd_refusal_e             gold_reason;
  logic        [     15:0] gold_tile_index;
  hd_box_t                 gold_tile;
  logic        [BLOCK_W:0] gold_blocks;
  logic        [     23:0] gold_coef_stride;
  logic        [     23:0] gold_code_stride;
  logic        [     23:0] gold_table_stride;
  logic        [     31:0] gold_code_offset;
  logic        [     31:0] gold_table_offset;
  logic                    gate_done;
  hd_refusal_e             gate_reason;
  logic        [     15:0] gate_tile_index;
  hd_box_t                 gate_tile;
  logic        [BLOCK_W:0] gate_blocks;
  logic        [     23:0] gate_coef_stride;
  logic        [     23:0] gate_code_stride;
  logic        [     23:0] gate_table_stride;
  logic        [     31:0] gate_code_offset;
  logic        [     31:0] gate_table_offset;

  hd_ctrl_check u_gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .cancel      (cancel),
      .start       (start),
      .job         (job),
      .work_base   (work_base),
      .slot_size   (slot_size),
      .commit      (commit),
      .done        (gold_done),
      .reason      (gold_reason),
      .tile_index  (gold_tile_index),
      .tile        (gold_tile),
      .blocks      (gold_blocks),
      .coef_stride (gold_coef_stride),
      .code_stride (gold_code_stride),
      .table_stride(gold_table_stride),
      .code_offset (gold_code_offset),
      .table_offset(gold_table_offset)
  );

  hd_ctrl_check_gate u_gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .cancel      (cancel),
      .start       (start),
      .job         (job),
      .work_base   (work_base),
      .slot_size   (slot_size),
      .commit      (commit),
      .done        (gate_done),
      .reason      (gate_reason),
      .tile_index  (gate_tile_index),
      .tile        (gate_tile),
      .blocks      (gate_blocks),
      .coef_stride (gate_coef_stride),
      .code_stride (gate_code_stride),
      .table_stride(gate_table_stride),
      .code_offset (gate_code_offset),
      .table_offset(gate_table_offset)
  );

  // ---------------------------------------------------------------------------
  // Start state
  // ---------------------------------------------------------------------------

  // Formal only: the first clock of a trace is marked by an initial value.
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  // Every register except main_siz, whose copy of the depth fields the
  // mutant changes
  logic same_check;

  assign same_check = (u_gold.entry_area == u_gate.entry_area) &&
                      (u_gold.entry_coef == u_gate.entry_coef) &&
                      (u_gold.entry_table == u_gate.entry_table) &&
                      (u_gold.index_product == u_gate.index_product) &&
                      (u_gold.last_budget == u_gate.last_budget) &&
                      (u_gold.layer == u_gate.layer) &&
                      (u_gold.main_valid == u_gate.main_valid) &&
                      (u_gold.pass_bytes == u_gate.pass_bytes) &&
                      (u_gold.planes_term == u_gate.planes_term) &&
                      (u_gold.state == u_gate.state) &&
                      (u_gold.step == u_gate.step) &&
                      (u_gold.table_product == u_gate.table_product) &&
                      (u_gold.tile == u_gate.tile) &&
                      (u_gold.tile_index == u_gate.tile_index) &&
                      (u_gold.u_bands.block_sum == u_gate.u_bands.block_sum) &&
                      (u_gold.u_bands.comp_mb_max == u_gate.u_bands.comp_mb_max) &&
                      (u_gold.u_bands.node_sum == u_gate.u_bands.node_sum) &&
                      (u_gold.u_bands.p_max == u_gate.u_bands.p_max) &&
                      (u_gold.u_bands.s1_box == u_gate.u_bands.s1_box) &&
                      (u_gold.u_bands.s1_comp == u_gate.u_bands.s1_comp) &&
                      (u_gold.u_bands.s1_mb == u_gate.u_bands.s1_mb) &&
                      (u_gold.u_bands.s1_shift == u_gate.u_bands.s1_shift) &&
                      (u_gold.u_bands.s1_step_bad == u_gate.u_bands.s1_step_bad) &&
                      (u_gold.u_bands.s1_valid == u_gate.u_bands.s1_valid) &&
                      (u_gold.u_bands.s1_xcb == u_gate.u_bands.s1_xcb) &&
                      (u_gold.u_bands.s1_ycb == u_gate.u_bands.s1_ycb) &&
                      (u_gold.u_bands.s2_cols == u_gate.u_bands.s2_cols) &&
                      (u_gold.u_bands.s2_rows == u_gate.u_bands.s2_rows) &&
                      (u_gold.u_bands.s2_valid == u_gate.u_bands.s2_valid) &&
                      (u_gold.u_bands.u_nodes.box == u_gate.u_bands.u_nodes.box) &&
                      (u_gold.u_bands.u_nodes.level_nodes == u_gate.u_bands.u_nodes.level_nodes) &&
                      (u_gold.u_bands.u_nodes.nodes == u_gate.u_bands.u_nodes.nodes) &&
                      (u_gold.u_bands.u_nodes.pair_mult == u_gate.u_bands.u_nodes.pair_mult) &&
                      (u_gold.u_bands.u_nodes.state == u_gate.u_bands.u_nodes.state) &&
                      (u_gold.u_bands.u_nodes.tree_height == u_gate.u_bands.u_nodes.tree_height) &&
                      (u_gold.u_bands.u_nodes.tree_sum == u_gate.u_bands.u_nodes.tree_sum) &&
                      (u_gold.u_bands.u_nodes.tree_width == u_gate.u_bands.u_nodes.tree_width) &&
                      (u_gold.u_bands.u_nodes.u_scale.addend == u_gate.u_bands.u_nodes.u_scale.addend) &&
                      (u_gold.u_bands.u_nodes.u_scale.bits_left == u_gate.u_bands.u_nodes.u_scale.bits_left) &&
                      (u_gold.u_bands.u_nodes.u_scale.busy == u_gate.u_bands.u_nodes.u_scale.busy) &&
                      (u_gold.u_bands.u_nodes.u_scale.product == u_gate.u_bands.u_nodes.u_scale.product) &&
                      (u_gold.u_bands.u_nodes.x_block == u_gate.u_bands.u_nodes.x_block) &&
                      (u_gold.u_bands.u_nodes.x_cell == u_gate.u_bands.u_nodes.x_cell) &&
                      (u_gold.u_bands.u_nodes.x_first == u_gate.u_bands.u_nodes.x_first) &&
                      (u_gold.u_bands.u_nodes.x_last == u_gate.u_bands.u_nodes.x_last) &&
                      (u_gold.u_bands.u_nodes.x_mult == u_gate.u_bands.u_nodes.x_mult) &&
                      (u_gold.u_bands.u_nodes.x_pick == u_gate.u_bands.u_nodes.x_pick) &&
                      (u_gold.u_bands.u_nodes.x_split == u_gate.u_bands.u_nodes.x_split) &&
                      (u_gold.u_bands.u_nodes.x_tail == u_gate.u_bands.u_nodes.x_tail) &&
                      (u_gold.u_bands.u_nodes.x_width == u_gate.u_bands.u_nodes.x_width) &&
                      (u_gold.u_bands.u_nodes.y_block == u_gate.u_bands.u_nodes.y_block) &&
                      (u_gold.u_bands.u_nodes.y_cell == u_gate.u_bands.u_nodes.y_cell) &&
                      (u_gold.u_bands.u_nodes.y_first == u_gate.u_bands.u_nodes.y_first) &&
                      (u_gold.u_bands.u_nodes.y_last == u_gate.u_bands.u_nodes.y_last) &&
                      (u_gold.u_bands.u_nodes.y_mult == u_gate.u_bands.u_nodes.y_mult) &&
                      (u_gold.u_bands.u_nodes.y_pick == u_gate.u_bands.u_nodes.y_pick) &&
                      (u_gold.u_bands.u_nodes.y_split == u_gate.u_bands.u_nodes.y_split) &&
                      (u_gold.u_bands.u_nodes.y_tail == u_gate.u_bands.u_nodes.y_tail) &&
                      (u_gold.u_bands.u_nodes.y_width == u_gate.u_bands.u_nodes.y_width) &&
                      (u_gold.u_bands.walk_band == u_gate.u_bands.walk_band) &&
                      (u_gold.u_bands.walk_comp == u_gate.u_bands.walk_comp) &&
                      (u_gold.u_bands.walk_index == u_gate.u_bands.walk_index) &&
                      (u_gold.u_bands.walk_res == u_gate.u_bands.walk_res) &&
                      (u_gold.u_mul.addend == u_gate.u_mul.addend) &&
                      (u_gold.u_mul.bits_left == u_gate.u_mul.bits_left) &&
                      (u_gold.u_mul.busy == u_gate.u_mul.busy) &&
                      (u_gold.u_mul.product == u_gate.u_mul.product) &&
                      (u_gold.verdict == u_gate.verdict) &&
                      (u_gold.x_span == u_gate.x_span) &&
                      (u_gold.x_start == u_gate.x_start) &&
                      (u_gold.y_span == u_gate.y_span) &&
                      (u_gold.y_start == u_gate.y_start);

  // Both copies start in one and the same state, in which the check is idle
  // and holds no main header copy, as a reset leaves it. Every other register
  // may hold any value.
  localparam logic [4:0] CHK_IDLE = 5'd0;

  always_comb begin
    if (first) begin
      assume (same_check && (u_gold.main_siz == u_gate.main_siz) &&
              (u_gold.state == CHK_IDLE) && !u_gold.main_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Equal outputs
  // ---------------------------------------------------------------------------

  always_comb begin
    a_done : assert (gold_done == gate_done);
    a_reason : assert (gold_reason == gate_reason);
    a_tile_index : assert (gold_tile_index == gate_tile_index);
    a_tile : assert (gold_tile == gate_tile);
    a_blocks : assert (gold_blocks == gate_blocks);
    a_coef_stride : assert (gold_coef_stride == gate_coef_stride);
    a_code_stride : assert (gold_code_stride == gate_code_stride);
    a_table_stride : assert (gold_table_stride == gate_table_stride);
    a_code_offset : assert (gold_code_offset == gate_code_offset);
    a_table_offset : assert (gold_table_offset == gate_table_offset);
  end

  // ---------------------------------------------------------------------------
  // Induction strengthening
  // ---------------------------------------------------------------------------

  // A valid main header copy holds the same grid and count on both sides,
  // and the depth of an unused component is zero in one and all ones in the
  // other, so comparing it with a job's fields gives the same result.
  logic same_main;

  always_comb begin
    same_main = (u_gold.main_siz.grid == u_gate.main_siz.grid) &&
                (u_gold.main_siz.ncomp == u_gate.main_siz.ncomp);
    for (int c = 0; c < COMPS_MAX; c++) begin
      if (3'(c) < u_gold.main_siz.ncomp) begin
        same_main = same_main && (u_gold.main_siz.depth[c] == u_gate.main_siz.depth[c]);
      end else begin
        same_main = same_main && (u_gold.main_siz.depth[c] == '0) &&
                    (u_gate.main_siz.depth[c] == '1);
      end
    end
  end

  always_comb begin
    a_check : assert (same_check);
    a_main : assert (!u_gold.main_valid || same_main);
  end

endmodule
