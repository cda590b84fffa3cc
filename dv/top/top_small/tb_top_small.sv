// =============================================================================
// tb_top_small.sv
// Top-level testbench on the smallest tested build
// =============================================================================

module tb_top_small;

  tb_top #(
      .NUM_CODERS (4),
      .CB_MAX_LOG2(4),
      .LEVELS_MAX (1)
  ) top ();

endmodule
