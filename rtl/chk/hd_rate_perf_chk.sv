// =============================================================================
// hd_rate_perf_chk.sv
// Clocks of the rate stage by step, one PERF line a tile
// =============================================================================

module hd_rate_perf_chk
  import hd_pkg::*;
  import hd_t2_pkg::*;
  import hd_rate_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      flush,
    input logic                      job_valid,
    input logic                      job_ready,
    input logic                      done_valid,
    input logic                      done_ready,
    input hd_rate_step_e             step,
    input logic                [3:0] layer,
    input logic                      sweep_go,
    input logic                      impossible,
    input logic                      fallback,
    // the tile's set-up: the load and the layout walk beside it
    input logic                      setup,
    input logic                      load_busy,
    // clock causes of a sweep
    input logic                      sweep_running,
    input logic                      walk_busy,
    input hd_rate_walk_state_e       walk_state,
    input logic                      walk_valid,
    input logic                      walk_ready,
    input hd_coder_op_e              walk_op,
    input logic                      contrib_valid,
    input logic                      contrib_ready,
    input logic                      source_active,
    input logic                      trial_pending,
    input logic                      queue_busy
);

  // fill step 1's exact check failed and the layer fell back to the
  // bisection choices, which a correct byte bound never lets happen
  c_fill1_fallback :
  cover property (@(posedge clk) disable iff (!rst_n || flush) fallback);

  // ---------------------------------------------------------------------------
  // Clock causes
  // ---------------------------------------------------------------------------

  // Each clock of a step gets one cause. An operation the walk offers and
  // the source does not take is charged to the source or the coder, and a
  // clock without an offer to the walk's own state.
  typedef enum int {
    CAUSE_BLOCK,
    CAUSE_BAND,
    CAUSE_PACKET,
    CAUSE_WINDOW,
    CAUSE_STALL,
    CAUSE_QUEUE,
    CAUSE_SETUP,
    CAUSE_DRAIN,
    CAUSE_BETWEEN,
    CAUSES
  } cause_e;

  cause_e cause;

  always_comb begin
    if (!sweep_running) begin
      cause = CAUSE_BETWEEN;
    end else if (walk_valid && walk_ready) begin
      case (walk_op)
        COP_BAND:                       cause = CAUSE_BAND;
        COP_LAYOUT, COP_MARK, COP_CODE: cause = CAUSE_BLOCK;
        default:                        cause = CAUSE_PACKET;
      endcase
    end else if (contrib_valid && !contrib_ready) begin
      cause = CAUSE_STALL;
    end else if (walk_valid && source_active) begin
      cause = CAUSE_WINDOW;
    end else if (walk_valid && trial_pending) begin
      cause = CAUSE_PACKET;
    end else if (walk_valid && queue_busy) begin
      cause = CAUSE_QUEUE;
    end else if (walk_valid) begin
      cause = CAUSE_PACKET;
    end else if (!walk_busy || walk_state == WALK_DRAIN) begin
      cause = CAUSE_DRAIN;
    end else if (walk_state inside {WALK_OPEN, WALK_OPENED, WALK_CLOSE, WALK_TRIAL}) begin
      cause = CAUSE_PACKET;
    end else begin
      cause = CAUSE_SETUP;
    end
  end

  longint unsigned by_cause   [8][CAUSES];
  longint unsigned step_sweeps[8];

  function automatic string step_name(input int step_index);
    case (step_index)
      int'(STEP_PREPARE): return "prepare";
      int'(STEP_BASE):    return "base";
      int'(STEP_SEARCH):  return "bisection";
      int'(STEP_FILL1):   return "fill1";
      int'(STEP_FILL2):   return "fill2";
      int'(STEP_COMMIT):  return "commit";
      default:            return "load";
    endcase
  endfunction

  // clocks from the job to the completion, and by step
  longint unsigned       tiles;
  longint unsigned       total;
  longint unsigned       by_step         [8];
  longint unsigned       fill2_trials;
  longint unsigned       fallbacks;
  longint unsigned       sweeps;
  longint unsigned       setup_clocks;
  longint unsigned       load_clocks;
  longint unsigned       layout_clocks;
  logic                  active;

  // clocks of the layer in hand by step, one line as its commit sweep ends
  longint unsigned       layer_total;
  longint unsigned       layer_by_step   [8];
  longint unsigned       layer_trials;
  longint unsigned       layer_fallbacks;
  longint unsigned       layer_sweeps;
  hd_rate_step_e         step_q;
  logic            [3:0] layer_q;
  logic                  layer_end;

  assign layer_end = step_q == STEP_COMMIT && step != STEP_COMMIT;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      active <= 1'b0;
      if (!rst_n) tiles <= 0;
    end else begin
      if (job_valid && job_ready) begin
        active        <= 1'b1;
        total         <= 0;
        fill2_trials  <= 0;
        fallbacks     <= 0;
        sweeps        <= 0;
        setup_clocks  <= 0;
        load_clocks   <= 0;
        layout_clocks <= 0;
        for (int i = 0; i < 8; i++) by_step[i] <= 0;
        for (int i = 0; i < 8; i++) step_sweeps[i] <= 0;
        for (int i = 0; i < 8; i++) begin
          for (int c = 0; c < int'(CAUSES); c++) by_cause[i][c] <= 0;
        end
        layer_total     <= 0;
        layer_trials    <= 0;
        layer_fallbacks <= 0;
        layer_sweeps    <= 0;
        for (int i = 0; i < 8; i++) layer_by_step[i] <= 0;
        step_q <= STEP_IDLE;
      end else if (active) begin
        total <= total + 1;
        by_step[int'(step)] <= by_step[int'(step)] + 1;
        by_cause[int'(step)][int'(cause)] <= by_cause[int'(step)][int'(cause)] + 1;
        if (sweep_go) step_sweeps[int'(step)] <= step_sweeps[int'(step)] + 1;
        if (sweep_go) sweeps <= sweeps + 1;
        if (sweep_go && step == STEP_FILL2) fill2_trials <= fill2_trials + 1;
        if (fallback) fallbacks <= fallbacks + 1;
        if (setup) setup_clocks <= setup_clocks + 1;
        if (setup && load_busy) load_clocks <= load_clocks + 1;
        if (setup && walk_busy) layout_clocks <= layout_clocks + 1;
        step_q  <= step;
        layer_q <= layer;
        if (layer_end) begin
          $display(
              "PERF rate_layer tile=%0d layer=%0d clocks=%0d prepare=%0d base=%0d bisection=%0d fill1=%0d fill2=%0d fill2_trials=%0d commit=%0d sweeps=%0d fallbacks=%0d",
              tiles, layer_q, layer_total, layer_by_step[int'(STEP_PREPARE)],
              layer_by_step[int'(STEP_BASE)], layer_by_step[int'(STEP_SEARCH)],
              layer_by_step[int'(STEP_FILL1)], layer_by_step[int'(STEP_FILL2)], layer_trials,
              layer_by_step[int'(STEP_COMMIT)], layer_sweeps, layer_fallbacks);
        end
        if (step != STEP_IDLE) begin
          layer_total <= (layer_end ? 0 : layer_total) + 1;
          layer_trials    <= (layer_end ? 0 : layer_trials) +
                             ((sweep_go && step == STEP_FILL2) ? 1 : 0);
          layer_fallbacks <= (layer_end ? 0 : layer_fallbacks) + (fallback ? 1 : 0);
          layer_sweeps <= (layer_end ? 0 : layer_sweeps) + (sweep_go ? 1 : 0);
          for (int i = 0; i < 8; i++) begin
            layer_by_step[i] <= ((layer_end ? 0 : layer_by_step[i]) + ((i == int'(step)) ? 1 : 0));
          end
        end
      end
      if (active && done_valid && done_ready) begin
        active <= 1'b0;
        $display(
            "PERF rate tile=%0d clocks=%0d load=%0d prepare=%0d base=%0d bisection=%0d fill1=%0d fill2=%0d fill2_trials=%0d commit=%0d sweeps=%0d fallbacks=%0d impossible=%0d setup=%0d tables=%0d layout=%0d",
            tiles, total + 1, by_step[int'(STEP_IDLE)], by_step[int'(STEP_PREPARE)],
            by_step[int'(STEP_BASE)], by_step[int'(STEP_SEARCH)], by_step[int'(STEP_FILL1)],
            by_step[int'(STEP_FILL2)], fill2_trials, by_step[int'(STEP_COMMIT)], sweeps, fallbacks,
            impossible, setup_clocks, load_clocks, layout_clocks);
        for (int i = int'(STEP_PREPARE); i <= int'(STEP_COMMIT); i++) begin
          $display(
              "PERF rate_cause tile=%0d step=%0s clocks=%0d sweeps=%0d block=%0d band=%0d packet=%0d window=%0d stall=%0d queue=%0d setup=%0d drain=%0d between=%0d",
              tiles, step_name(i), by_step[i], step_sweeps[i], by_cause[i][CAUSE_BLOCK],
              by_cause[i][CAUSE_BAND], by_cause[i][CAUSE_PACKET], by_cause[i][CAUSE_WINDOW],
              by_cause[i][CAUSE_STALL], by_cause[i][CAUSE_QUEUE], by_cause[i][CAUSE_SETUP],
              by_cause[i][CAUSE_DRAIN], by_cause[i][CAUSE_BETWEEN]);
        end
        tiles <= tiles + 1;
      end
    end
  end


endmodule
