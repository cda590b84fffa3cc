// =============================================================================
// hd_tb_pkg.sv
// Top-level testbench classes
// =============================================================================

package hd_tb_pkg;

  `include "hd_tb_rand.svh"
  `include "hd_tb_report.svh"
  `include "hd_tb_job.svh"
  `include "hd_tb_image.svh"
  `include "hd_tb_dram.svh"
  `include "hd_tb_axi_monitor.svh"
  `include "hd_tb_apb_driver.svh"
  `include "hd_tb_cover.svh"
  `include "hd_tb_ref.svh"
  `include "hd_tb_scoreboard.svh"
  `include "hd_tb_gen.svh"
  `include "hd_tb_random_job.svh"
  `include "hd_tb_env.svh"
  `include "hd_tb_tests_fill.svh"
  `include "hd_tb_tests_grid.svh"
  `include "hd_tb_tests.svh"
  `include "hd_tb_tests_err.svh"
  `include "hd_tb_tests_ctrl.svh"

endpackage
