// =============================================================================
// hd_t2_order.sv
// Packet order and precinct walk of a run
// =============================================================================

module hd_t2_order
  import hd_pkg::*;
  import hd_t2_pkg::*;
#(
    parameter bit DRY = 1'b0
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           flush,
    input  hd_job_t                        job,
    input  logic                           geom_start,
    output logic                           geom_ready,
    input  logic                           start_pre,
    input  logic                           start_pkt,
    input  logic                           advance,
    output logic                           ready,
    output logic                           done,
    output logic              [       4:0] layer,
    output logic              [PART_W-1:0] bin,
    input  logic                           walk_start,
    input  logic                           with_band,
    input  hd_coder_op_e                   block_op,
           hd_t2_walk_if.iter              walk,
    output logic                           walk_done
);

  logic          [COMP_W-1:0] comp;
  logic          [ RES_W-1:0] res_index;
  logic          [       1:0] sel_band;
  logic          [GRID_W-1:0] px;
  logic          [GRID_W-1:0] py;
  // the precinct index is kept for packet traces
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [PREC_W-1:0] precinct;
  /* verilator lint_on UNUSEDSIGNAL */
  hd_band_grid_t              band;
  hd_res_grid_t               res;

  // tile-parts as the split rule of the job gives
  assign bin = !job.tp_split ? '0 :
               (job.prog == PROG_LRCP) ? PART_W'(layer) :
               (job.prog == PROG_CPRL) ? PART_W'(comp) :
               (job.prog == PROG_PCRL) ? '0 : PART_W'(res_index);

  hd_t2_geom u_geom (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .start   (geom_start),
      .job     (job),
      .ready   (geom_ready),
      .sel_comp(comp),
      .sel_res (res_index),
      .sel_band(sel_band),
      .band    (band),
      .res     (res)
  );

  hd_t2_iter #(
      .DRY(DRY)
  ) u_iter (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .job      (job),
      .res      (res),
      .start_pre(start_pre),
      .start_pkt(start_pkt),
      .advance  (advance),
      .ready    (ready),
      .done     (done),
      .it_comp  (comp),
      .it_res   (res_index),
      .it_layer (layer),
      .it_px    (px),
      .it_py    (py),
      .it_prec  (precinct)
  );

  hd_t2_walk u_walk (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .start      (walk_start),
      .with_band  (with_band),
      .block_op   (block_op),
      .single_band(res_index == '0),
      .px         (px),
      .py         (py),
      .sel_band   (sel_band),
      .band       (band),
      .walk       (walk),
      .done       (walk_done)
  );

endmodule
