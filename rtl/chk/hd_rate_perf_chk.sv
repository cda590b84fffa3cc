// =============================================================================
// hd_rate_perf_chk.sv
// Clocks of the rate stage by step, one PERF line a tile
// =============================================================================

module hd_rate_perf_chk
  import hd_pkg::*;
  import hd_rate_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          flush,
    input logic          job_valid,
    input logic          job_ready,
    input logic          done_valid,
    input logic          done_ready,
    input hd_rate_step_e step,
    input logic    [3:0] layer,
    input logic          sweep_go,
    input logic          impossible,
    input logic          fallback
);

  // fill step 1's exact check failed and the layer fell back to the
  // bisection choices, which a correct byte bound never lets happen
  c_fill1_fallback :
  cover property (@(posedge clk) disable iff (!rst_n || flush) fallback);

  // clocks from the job to the completion, and by step
  longint unsigned tiles;
  longint unsigned total;
  longint unsigned by_step[8];
  longint unsigned fill2_trials;
  longint unsigned fallbacks;
  longint unsigned sweeps;
  logic            active;

  // clocks of the layer in hand by step, one line as its commit sweep ends
  longint unsigned layer_total;
  longint unsigned layer_by_step[8];
  longint unsigned layer_trials;
  longint unsigned layer_fallbacks;
  longint unsigned layer_sweeps;
  hd_rate_step_e   step_q;
  logic    [3:0]   layer_q;
  logic            layer_end;

  assign layer_end = step_q == STEP_COMMIT && step != STEP_COMMIT;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      active <= 1'b0;
      if (!rst_n) tiles <= 0;
    end else begin
      if (job_valid && job_ready) begin
        active       <= 1'b1;
        total        <= 0;
        fill2_trials <= 0;
        fallbacks    <= 0;
        sweeps       <= 0;
        for (int i = 0; i < 8; i++) by_step[i] <= 0;
        layer_total     <= 0;
        layer_trials    <= 0;
        layer_fallbacks <= 0;
        layer_sweeps    <= 0;
        for (int i = 0; i < 8; i++) layer_by_step[i] <= 0;
        step_q <= STEP_IDLE;
      end else if (active) begin
        total <= total + 1;
        by_step[int'(step)] <= by_step[int'(step)] + 1;
        if (sweep_go) sweeps <= sweeps + 1;
        if (sweep_go && step == STEP_FILL2) fill2_trials <= fill2_trials + 1;
        if (fallback) fallbacks <= fallbacks + 1;
        step_q  <= step;
        layer_q <= layer;
        if (layer_end) begin
          $display(
              "PERF rate_layer tile=%0d layer=%0d clocks=%0d prepare=%0d base=%0d bisection=%0d fill1=%0d exact_check=%0d fill2=%0d fill2_trials=%0d commit=%0d sweeps=%0d fallbacks=%0d",
              tiles, layer_q, layer_total, layer_by_step[int'(STEP_PREPARE)],
              layer_by_step[int'(STEP_BASE)], layer_by_step[int'(STEP_SEARCH)],
              layer_by_step[int'(STEP_FILL1)], layer_by_step[int'(STEP_EXACT)],
              layer_by_step[int'(STEP_FILL2)], layer_trials, layer_by_step[int'(STEP_COMMIT)],
              layer_sweeps, layer_fallbacks);
        end
        if (step != STEP_IDLE) begin
          layer_total     <= (layer_end ? 0 : layer_total) + 1;
          layer_trials    <= (layer_end ? 0 : layer_trials) +
                             ((sweep_go && step == STEP_FILL2) ? 1 : 0);
          layer_fallbacks <= (layer_end ? 0 : layer_fallbacks) + (fallback ? 1 : 0);
          layer_sweeps    <= (layer_end ? 0 : layer_sweeps) + (sweep_go ? 1 : 0);
          for (int i = 0; i < 8; i++) begin
            layer_by_step[i] <= ((layer_end ? 0 : layer_by_step[i]) +
                                 ((i == int'(step)) ? 1 : 0));
          end
        end
      end
      if (active && done_valid && done_ready) begin
        active <= 1'b0;
        $display(
            "PERF rate tile=%0d clocks=%0d load=%0d prepare=%0d base=%0d bisection=%0d fill1=%0d exact_check=%0d fill2=%0d fill2_trials=%0d commit=%0d sweeps=%0d fallbacks=%0d impossible=%0d",
            tiles, total + 1, by_step[int'(STEP_IDLE)], by_step[int'(STEP_PREPARE)],
            by_step[int'(STEP_BASE)], by_step[int'(STEP_SEARCH)], by_step[int'(STEP_FILL1)],
            by_step[int'(STEP_EXACT)], by_step[int'(STEP_FILL2)], fill2_trials,
            by_step[int'(STEP_COMMIT)], sweeps, fallbacks, impossible);
        tiles <= tiles + 1;
      end
    end
  end


endmodule
