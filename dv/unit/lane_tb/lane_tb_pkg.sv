// =============================================================================
// lane_tb_pkg.sv
// Classes of the assembled lane testbench
// =============================================================================

package lane_tb_pkg;

  import hd_pkg::*;
  import hd_model_pkg::*;

  `include "lane_tb_rand.svh"
  `include "lane_tb_case.svh"
  `include "lane_tb_probe.svh"
  `include "lane_tb_ends.svh"
  `include "lane_tb_gen.svh"
  `include "lane_tb_axi.svh"
  `include "lane_tb_env.svh"

endpackage
