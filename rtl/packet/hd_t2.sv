// =============================================================================
// hd_t2.sv
// Packet stage: progression, headers and body gather
// =============================================================================

module hd_t2
  import hd_pkg::*;
  import hd_t2_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               flush,
          hd_job_if.unit      job,
          hd_alloc_if.dst     alloc,
          hd_axi_rd_if.client axi,
          hd_pkt_if.src       pkt
);

  // ---------------------------------------------------------------------------
  // Allocation buffer
  // ---------------------------------------------------------------------------

  // The committed allocation is taken as soon as it is offered, so hd_rate
  // can finish its tile before this stage takes the job.
  logic                                  held;
  hd_token_t                             held_tok;
  logic      [LAYERS_MAX-1:0]            held_every;
  logic      [LAYERS_MAX-1:0][SLOPE_W:0] held_threshold;
  logic      [    PART_W-1:0]            held_parts;
  logic      [ PARTS_MAX-1:0][     31:0] held_bytes;
  logic                                  running;
  logic                                  plan_sent;
  logic                                  start;
  logic                                  engine_busy;
  logic                                  engine_seen;
  // compared with the dry run by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [    PART_W-1:0]            real_parts;
  logic      [ PARTS_MAX-1:0][     31:0] real_bytes;
  logic      [LAYERS_MAX-1:0][     31:0] real_layer_bytes;
  /* verilator lint_on UNUSEDSIGNAL */

  assign alloc.ready = !held;
  assign job.ready   = held && !running;
  assign start       = job.valid && job.ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      held           <= 1'b0;
      held_tok       <= '0;
      held_every     <= '0;
      held_threshold <= '0;
      held_parts     <= '0;
      held_bytes     <= '0;
      running        <= 1'b0;
      plan_sent      <= 1'b0;
      engine_seen    <= 1'b0;
    end else begin
      if (engine_busy) begin
        engine_seen <= 1'b1;
      end
      if (alloc.valid && alloc.ready) begin
        held           <= 1'b1;
        held_tok       <= alloc.tok;
        held_every     <= alloc.every_pass;
        held_threshold <= alloc.threshold;
        held_parts     <= alloc.parts;
        held_bytes     <= alloc.part_bytes;
      end
      if (start) begin
        running     <= 1'b1;
        plan_sent   <= 1'b0;
        engine_seen <= 1'b0;
      end
      if (pkt.plan_valid && pkt.plan_ready) begin
        plan_sent <= 1'b1;
      end
      if (running && plan_sent && engine_seen && !engine_busy) begin
        running <= 1'b0;
        held    <= 1'b0;
      end
    end
  end

  assign pkt.plan_valid = running && !plan_sent;
  assign pkt.plan_tok   = held_tok;
  assign pkt.plan_parts = held_parts;
  assign pkt.plan_bytes = held_bytes;

  // ---------------------------------------------------------------------------
  // Fill records
  // ---------------------------------------------------------------------------

  logic [        3:0] fill_layer;
  logic [BLOCK_W-1:0] fill_block;
  logic               fill_take;
  logic               fill_hit;
  logic [ PASS_W-1:0] fill_passes;
  logic [  LEN_W-1:0] fill_bytes;
  // checked by the bound checker at the end of the run
  /* verilator lint_off UNUSEDSIGNAL */
  logic               fill_left;
  logic               fill_overrun;
  /* verilator lint_on UNUSEDSIGNAL */

  // Records of the next tile are refused until this tile's run has ended,
  // because they share one memory.
  hd_t2_fill u_fill (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .accept    (!held),
      .clear     (running && plan_sent && engine_seen && !engine_busy),
      .rec_valid (alloc.fill_valid),
      .rec_ready (alloc.fill_ready),
      .rec_layer (alloc.fill_layer),
      .rec_block (alloc.fill_block),
      .rec_passes(alloc.fill_passes),
      .rec_bytes (alloc.fill_bytes),
      .rewind    (start),
      .layer     (fill_layer),
      .block     (fill_block),
      .take      (fill_take),
      .hit       (fill_hit),
      .passes    (fill_passes),
      .bytes     (fill_bytes),
      .left      (fill_left),
      .overrun   (fill_overrun)
  );

  // ---------------------------------------------------------------------------
  // Real run
  // ---------------------------------------------------------------------------

  // The engine reads the held thresholds through its run without a copy of
  // its own, because the next allocation is taken only after the run ends.

  hd_t2_engine u_engine (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .start         (start),
      .job           (job.job),
      .layout        (job.layout),
      .every_pass    (held_every),
      .threshold     (held_threshold),
      .fill_layer    (fill_layer),
      .fill_block    (fill_block),
      .fill_take     (fill_take),
      .fill_hit      (fill_hit),
      .fill_passes   (fill_passes),
      .fill_bytes    (fill_bytes),
      .busy          (engine_busy),
      .parts         (real_parts),
      .part_bytes    (real_bytes),
      .layer_bytes   (real_layer_bytes),
      .out_valid     (pkt.valid),
      .out_ready     (pkt.ready),
      .out_data      (pkt.data),
      .out_count     (pkt.count),
      .out_part_start(pkt.part_start),
      .axi           (axi)
  );

endmodule
