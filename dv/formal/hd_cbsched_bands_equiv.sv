// =============================================================================
// hd_cbsched_bands_equiv.sv
// Miter of hd_cbsched_bands against mutant M21
// =============================================================================

module hd_cbsched_bands_equiv
  import hd_pkg::*;
  import hd_cbsched_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    flush,
    input logic    start,
    input hd_job_t job
);

  logic                    gold_busy;
  logic                    gold_entry_valid;
  logic      [TBAND_W-1:0] gold_entry_index;
  hd_sband_t               gold_entry;
  logic                    gate_busy;
  logic                    gate_entry_valid;
  logic      [TBAND_W-1:0] gate_entry_index;
  hd_sband_t               gate_entry;

  hd_cbsched_bands u_gold (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .start      (start),
      .job        (job),
      .busy       (gold_busy),
      .entry_valid(gold_entry_valid),
      .entry_index(gold_entry_index),
      .entry      (gold_entry)
  );

  hd_cbsched_bands_gate u_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .start      (start),
      .job        (job),
      .busy       (gate_busy),
      .entry_valid(gate_entry_valid),
      .entry_index(gate_entry_index),
      .entry      (gate_entry)
  );

  // ---------------------------------------------------------------------------
  // Start state
  // ---------------------------------------------------------------------------

  // Formal only: the first clock of a trace is marked by an initial value.
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  // Every register except across, which the mutant writes
  logic same_walk;

  assign same_walk = (u_gold.state == u_gate.state) && (u_gold.index == u_gate.index) &&
                     (u_gold.running == u_gate.running) && (u_gold.box == u_gate.box) &&
                     (u_gold.present == u_gate.present) &&
                     (u_gold.xcb_clip == u_gate.xcb_clip) &&
                     (u_gold.ycb_clip == u_gate.ycb_clip) && (u_gold.down == u_gate.down) &&
                     (u_gold.product == u_gate.product) && (u_gold.step == u_gate.step) &&
                     (u_gold.entry_valid == u_gate.entry_valid) &&
                     (u_gold.entry_index == u_gate.entry_index) &&
                     (u_gold.entry == u_gate.entry);

  // Both copies start in one and the same state, which may be any state.
  always_comb begin
    if (first) begin
      assume (same_walk && (u_gold.across == u_gate.across));
    end
  end

  // ---------------------------------------------------------------------------
  // Equal outputs
  // ---------------------------------------------------------------------------

  always_comb begin
    a_busy : assert (gold_busy == gate_busy);
    a_valid : assert (gold_entry_valid == gate_entry_valid);
    a_index : assert (gold_entry_index == gate_entry_index);
    a_entry : assert (gold_entry == gate_entry);
  end

  // ---------------------------------------------------------------------------
  // Induction strengthening
  // ---------------------------------------------------------------------------

  // The counts of an absent band differ, and down is zero until the next
  // band rewrites both, so the product never adds them.
  always_comb begin
    a_walk : assert (same_walk);
    a_across : assert ((u_gold.across == u_gate.across) || (u_gold.down == '0));
  end

endmodule
