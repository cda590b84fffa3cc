// =============================================================================
// tb_top_mid.sv
// Top-level testbench on the middle tested build
// =============================================================================

module tb_top_mid;

  tb_top #(
      .NUM_CODERS (8),
      .CB_MAX_LOG2(5),
      .LEVELS_MAX (3)
  ) top ();

endmodule
