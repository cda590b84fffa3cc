// =============================================================================
// hd_cbsched_formal.sv
// Scheduler with free lanes, jobs and read slave
// =============================================================================

module hd_cbsched_formal
  import hd_pkg::*;
#(
    parameter int unsigned NUM_CODERS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // job and block-row reports
    input logic                         job_valid,
    input hd_job_t                      job_data,
    input hd_token_t                    job_tok,
    input hd_slot_layout_t              job_layout,
    input logic                         report_valid,
    input logic            [SLOT_W-1:0] report_slot,
    input logic            [COMP_W-1:0] report_comp,
    input logic            [ RES_W-1:0] report_res,
    input hd_band_e                     report_band,
    input logic                         report_end,
    input logic                         done_ready,

    // read slave
    input logic                  arready,
    input logic                  rvalid_choice,
    input logic                  rlast,
    input logic [AXI_DATA_W-1:0] rdata,

    // lanes
    input logic         [NUM_CODERS-1:0] start_ready_choice,
    input logic         [NUM_CODERS-1:0] done_choice,
    input hd_blk_done_t [NUM_CODERS-1:0] done_data
);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  // Formal only: the initial values start every trace in reset.
  logic       was_running = 1'b0;
  logic [1:0] reset_clocks = 2'd0;

  always_ff @(posedge clk) begin
    was_running <= rst_n;
    if (rst_n) begin
      reset_clocks <= 2'd0;
    end else if (reset_clocks != 2'd2) begin
      reset_clocks <= reset_clocks + 2'd1;
    end
  end

  // A reset lasts at least two clocks, because the lane start and fill
  // outputs still show the old state in its first clock.
  always_comb begin
    if (rst_n) begin
      assume (was_running || reset_clocks == 2'd2);
    end
  end

  // ---------------------------------------------------------------------------
  // Scheduler
  // ---------------------------------------------------------------------------

  hd_job_if job ();
  hd_rowrdy_if rowrdy ();
  hd_axi_rd_if axi ();
  hd_lane_if lanes[NUM_CODERS] ();
  hd_done_if done ();

  hd_cbsched #(
      .NUM_CODERS(NUM_CODERS)
  ) u_cbsched (
      .clk   (clk),
      .rst_n (rst_n),
      .flush (flush),
      .job   (job),
      .rowrdy(rowrdy),
      .axi   (axi),
      .lanes (lanes),
      .done  (done)
  );

  // ---------------------------------------------------------------------------
  // Jobs, reports and completion
  // ---------------------------------------------------------------------------

  assign job.valid        = job_valid;
  assign job.job          = job_data;
  assign job.tok          = job_tok;
  assign job.layout       = job_layout;

  assign rowrdy.valid     = report_valid;
  assign rowrdy.slot      = report_slot;
  assign rowrdy.seq       = '0;
  assign rowrdy.comp      = report_comp;
  assign rowrdy.res       = report_res;
  assign rowrdy.band      = report_band;
  assign rowrdy.block_row = '0;
  assign rowrdy.tile_end  = report_end;

  assign done.ready       = done_ready;

  always_comb begin
    assume (32'(job_tok.slot) < TILE_SLOTS);
    assume (32'(report_slot) < TILE_SLOTS);
  end

  // ---------------------------------------------------------------------------
  // Read slave
  // ---------------------------------------------------------------------------

  // Beat counts and data are left free, so any burst length is covered.
  logic [3:0] outstanding;

  assign axi.arready = arready;
  assign axi.rvalid  = rvalid_choice && (outstanding != '0);
  assign axi.rlast   = rlast;
  assign axi.rdata   = rdata;
  assign axi.rresp   = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + 4'(axi.arvalid && axi.arready)
                   - 4'(axi.rvalid && axi.rready && axi.rlast);
    end
  end

  // ---------------------------------------------------------------------------
  // Flush
  // ---------------------------------------------------------------------------

  // hd_ctrl holds flush through its drain and report steps, so a flush lasts
  // at least two clocks.
  logic [1:0] flush_history = 2'b00;

  always_ff @(posedge clk) begin
    flush_history <= {flush_history[0], flush};
  end

  always_comb begin
    if (flush_history == 2'b01) begin
      assume (flush);
    end
  end

  // The flush also lasts until every read has returned, as hd_ctrl waits for
  // an idle port A arbiter before it ends the abort. A read address may still
  // be offered when it ends, and the fetch must drop that burst.
  always_comb begin
    if (flush_history[0] && !flush) begin
      assume (outstanding == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------

  // A lane owns a block from its start handshake to its completion, and a
  // flush abandons that block without a completion.
  logic [NUM_CODERS-1:0] coding;
  logic [NUM_CODERS-1:0] done_valid;

  for (genvar l = 0; l < NUM_CODERS; l++) begin : g_lane
    assign lanes[l].idle        = !coding[l];
    assign lanes[l].start_ready = !coding[l] && start_ready_choice[l];
    assign lanes[l].done_valid  = done_valid[l];
    assign lanes[l].done        = done_data[l];
    assign lanes[l].busy        = coding[l];
    assign lanes[l].mq_active   = 1'b0;

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        coding[l]     <= 1'b0;
        done_valid[l] <= 1'b0;
      end else if (lanes[l].start_valid && lanes[l].start_ready) begin
        coding[l] <= 1'b1;
      end else if (done_valid[l] && lanes[l].done_ready) begin
        coding[l]     <= 1'b0;
        done_valid[l] <= 1'b0;
      end else if (coding[l] && done_choice[l]) begin
        done_valid[l] <= 1'b1;
      end
    end
  end

endmodule
