// =============================================================================
// hd_rate.sv
// Rate stage: layer thresholds by bisection over exact dry runs
// =============================================================================

module hd_rate
  import hd_pkg::*;
  import hd_t2_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               flush,
          hd_job_if.unit      job,
          hd_axi_rd_if.client axi,
          hd_alloc_if.src     alloc,
          hd_done_if.unit     done
);

  localparam int unsigned ITERATIONS = 16;
  localparam int unsigned THRESH_W = SLOPE_W + 1;
  localparam int unsigned LAYER_W = $clog2(LAYERS_MAX);
  localparam int unsigned CHECK_W = $clog2(LAYERS_MAX + 1);
  localparam logic [THRESH_W-1:0] THRESH_NONE = THRESH_W'(1 << SLOPE_W);
  localparam logic [THRESH_W-1:0] THRESH_FIRST = THRESH_W'(1 << (SLOPE_W - 1));
  localparam logic [31:0] PART_MARKER_BYTES = 32'd14;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_START,
    ST_RUN,
    ST_CHECK,
    ST_DECIDE,
    ST_COMMIT,
    ST_DONE
  } state_e;

  // a trial of the bisection, the run at the previous threshold, or the
  // final run with every layer committed
  typedef enum logic [1:0] {
    PH_SEARCH,
    PH_EMPTY,
    PH_FINAL
  } phase_e;

  state_e                                   state;
  phase_e                                   phase;
  hd_token_t                                tok;
  logic      [LAYERS_MAX-1:0][        31:0] budget;
  logic                                     part_per_layer;
  logic      [LAYERS_MAX-1:0]               budgeted;
  logic      [LAYERS_MAX-1:0]               searched;
  logic      [   LAYER_W-1:0]               layer;
  logic      [  THRESH_W-1:0]               lo;
  logic      [  THRESH_W-1:0]               hi;
  logic      [  THRESH_W-1:0]               mid;
  logic      [           4:0]               iteration;
  logic                                     any_fit;
  logic                                     impossible;
  logic      [LAYERS_MAX-1:0]               every;
  logic      [LAYERS_MAX-1:0][THRESH_W-1:0] threshold;
  logic      [LAYERS_MAX-1:0]               trial_every;
  logic      [LAYERS_MAX-1:0][THRESH_W-1:0] trial_threshold;
  logic      [LAYERS_MAX-1:0]               start_every;
  logic      [LAYERS_MAX-1:0][THRESH_W-1:0] start_threshold;
  logic                                     engine_start;
  logic                                     engine_busy;
  logic      [    PART_W-1:0]               parts;
  logic      [ PARTS_MAX-1:0][        31:0] part_bytes;
  logic      [LAYERS_MAX-1:0][        31:0] layer_bytes;
  logic      [          31:0]               total;

  // ---------------------------------------------------------------------------
  // Budgeted layers
  // ---------------------------------------------------------------------------

  // A layer is searched when it or a later layer of the tile has a budget.
  // Later layers without a budget take every pass.
  logic      [LAYERS_MAX-1:0]               job_budgeted;
  logic      [LAYERS_MAX-1:0]               job_searched;
  logic                                     job_any_budget;

  always_comb begin
    for (int l = 0; l < int'(LAYERS_MAX); l++) begin
      job_budgeted[l] = (l < int'(job.job.layers)) && (job.job.budget[l] != '0);
    end
    job_searched[LAYERS_MAX-1] = job_budgeted[LAYERS_MAX-1];
    for (int l = int'(LAYERS_MAX) - 2; l >= 0; l--) begin
      job_searched[l] = job_budgeted[l] || job_searched[l+1];
    end
    job_any_budget = job_searched[0];
  end

  assign mid = THRESH_W'(({1'b0, lo} + {1'b0, hi}) >> 1);

  // ---------------------------------------------------------------------------
  // Engine settings of a run
  // ---------------------------------------------------------------------------

  // Layers before the current one keep their committed settings, and later
  // layers send nothing, so their packets are empty and each later budget is
  // checked against the empty-packet bytes it must still hold.
  always_comb begin
    for (int l = 0; l < int'(LAYERS_MAX); l++) begin
      if (phase == PH_FINAL || l < int'(layer)) begin
        trial_every[l]     = every[l];
        trial_threshold[l] = threshold[l];
      end else if (l == int'(layer)) begin
        trial_every[l]     = 1'b0;
        trial_threshold[l] = (phase == PH_EMPTY) ? hi : mid;
      end else begin
        trial_every[l]     = 1'b0;
        trial_threshold[l] = THRESH_NONE;
      end
    end
  end

  // The first run starts at the job handshake, before the budgets are held:
  // the middle of the first layer's search, or the final run without budgets.
  always_comb begin
    if (state == ST_IDLE) begin
      start_every     = job_any_budget ? '0 : '1;
      start_threshold = '0;
      if (job_any_budget) begin
        for (int l = 0; l < int'(LAYERS_MAX); l++) begin
          start_threshold[l] = (l == 0) ? THRESH_FIRST : THRESH_NONE;
        end
      end
    end else begin
      start_every     = trial_every;
      start_threshold = trial_threshold;
    end
  end

  assign job.ready    = state == ST_IDLE;
  assign engine_start = (job.valid && job.ready) || (state == ST_START);

  // ---------------------------------------------------------------------------
  // Budget check of a run
  // ---------------------------------------------------------------------------

  // Cumulative bytes are added one layer a clock and compared a clock later.
  // Each tile-part adds its SOT and SOD markers, all of them at the start
  // unless the tile-parts are the layers themselves.
  logic [CHECK_W-1:0] check_k;
  logic [       31:0] cumulative;
  logic [       31:0] check_budget;
  logic               check_enable;
  logic               fits;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      check_k      <= '0;
      cumulative   <= '0;
      check_budget <= '0;
      check_enable <= 1'b0;
      fits         <= 1'b0;
    end else if (state == ST_RUN) begin
      check_k      <= '0;
      cumulative   <= part_per_layer ? '0 : (32'(parts) << 4) - (32'(parts) << 1);
      check_enable <= 1'b0;
      fits         <= 1'b1;
    end else if (state == ST_CHECK) begin
      if (check_enable && cumulative > check_budget) begin
        fits <= 1'b0;
      end
      if (check_k != CHECK_W'(LAYERS_MAX)) begin
        cumulative   <= cumulative + layer_bytes[check_k[LAYER_W-1:0]] +
                        (part_per_layer ? PART_MARKER_BYTES : '0);
        check_budget <= budget[check_k[LAYER_W-1:0]];
        check_enable <= budgeted[check_k[LAYER_W-1:0]] && (check_k[LAYER_W-1:0] >= layer);
        check_k <= check_k + 1'b1;
      end else begin
        check_enable <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Layer sequence
  // ---------------------------------------------------------------------------

  logic last_search;
  logic next_searched;

  assign last_search   = iteration == 5'(ITERATIONS - 1);
  assign next_searched = (int'(layer) < int'(LAYERS_MAX) - 1) && searched[layer+1'b1];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state          <= ST_IDLE;
      phase          <= PH_FINAL;
      tok            <= '0;
      budget         <= '0;
      part_per_layer <= 1'b0;
      budgeted       <= '0;
      searched       <= '0;
      layer          <= '0;
      lo             <= '0;
      hi             <= '0;
      iteration      <= '0;
      any_fit        <= 1'b0;
      impossible     <= 1'b0;
      every          <= '0;
      threshold      <= '0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (job.valid) begin
            tok            <= job.tok;
            budget         <= job.job.budget;
            part_per_layer <= job.job.tp_split && (job.job.prog == PROG_LRCP);
            budgeted       <= job_budgeted;
            searched       <= job_searched;
            layer          <= '0;
            lo             <= '0;
            hi             <= THRESH_NONE;
            iteration      <= '0;
            any_fit        <= 1'b0;
            impossible     <= 1'b0;
            every          <= ~job_searched;
            threshold      <= '0;
            phase          <= job_any_budget ? PH_SEARCH : PH_FINAL;
            state          <= ST_RUN;
          end
        end

        ST_START: begin
          state <= ST_RUN;
        end

        ST_RUN: begin
          if (!engine_busy) begin
            state <= (phase == PH_FINAL) ? ST_COMMIT : ST_CHECK;
          end
        end

        ST_CHECK: begin
          if (check_k == CHECK_W'(LAYERS_MAX) && !check_enable) begin
            state <= ST_DECIDE;
          end
        end

        ST_DECIDE: begin
          state <= ST_START;
          if (phase == PH_SEARCH) begin
            if (fits) begin
              hi      <= mid;
              any_fit <= 1'b1;
            end else begin
              lo <= mid;
            end
            iteration <= iteration + 1'b1;
          end
          if (phase == PH_EMPTY && !fits) begin
            impossible <= 1'b1;
          end

          // T_l is the upper bound once the search ends. Without any trial
          // that fits, the layer's previous threshold is run once to see
          // whether the budget can hold even no new contribution.
          if ((phase == PH_SEARCH && last_search) || phase == PH_EMPTY) begin
            if (phase == PH_SEARCH && !fits && !any_fit) begin
              phase <= PH_EMPTY;
            end else begin
              threshold[layer] <= (phase == PH_SEARCH && fits) ? mid : hi;
              iteration        <= '0;
              any_fit          <= 1'b0;
              lo               <= '0;
              if (next_searched) begin
                layer <= layer + 1'b1;
                hi    <= (phase == PH_SEARCH && fits) ? mid : hi;
                phase <= PH_SEARCH;
              end else begin
                phase <= PH_FINAL;
              end
            end
          end
        end

        ST_COMMIT: begin
          if (alloc.ready) begin
            state <= ST_DONE;
          end
        end

        ST_DONE: begin
          if (done.ready) begin
            state <= ST_IDLE;
          end
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Dry run
  // ---------------------------------------------------------------------------

  // the dry run counts bytes and streams none
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  dry_valid;
  logic [AXI_DATA_W-1:0] dry_data;
  logic [           4:0] dry_count;
  logic                  dry_part_start;
  /* verilator lint_on UNUSEDSIGNAL */

  hd_t2_engine #(
      .DRY(1'b1)
  ) u_engine (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .start         (engine_start),
      .rerun         (state == ST_START),
      .job           (job.job),
      .layout        (job.layout),
      .every_pass    (start_every),
      .threshold     (start_threshold),
      .busy          (engine_busy),
      .parts         (parts),
      .part_bytes    (part_bytes),
      .layer_bytes   (layer_bytes),
      .out_valid     (dry_valid),
      .out_ready     (1'b1),
      .out_data      (dry_data),
      .out_count     (dry_count),
      .out_part_start(dry_part_start),
      .axi           (axi)
  );

  // ---------------------------------------------------------------------------
  // Commit and completion
  // ---------------------------------------------------------------------------

  logic [7:0] flags;

  always_comb begin
    total = '0;
    for (int p = 0; p < int'(PARTS_MAX); p++) begin
      total = total + part_bytes[p];
    end
    flags                         = '0;
    flags[FLAG_BUDGET_IMPOSSIBLE] = impossible;
  end

  assign alloc.valid       = state == ST_COMMIT;
  assign alloc.tok         = tok;
  assign alloc.every_pass  = every;
  assign alloc.threshold   = threshold;
  assign alloc.parts       = parts;
  assign alloc.part_bytes  = part_bytes;
  assign alloc.flags       = flags;
  assign alloc.fill_valid  = 1'b0;

  // no fill records yet
  /* verilator lint_off UNUSEDSIGNAL */
  logic fill_ready_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign fill_ready_unused = alloc.fill_ready;
  assign alloc.fill_layer  = '0;
  assign alloc.fill_block  = '0;
  assign alloc.fill_passes = '0;
  assign alloc.fill_bytes  = '0;

  assign done.valid        = state == ST_DONE;
  assign done.tok          = tok;
  assign done.result.code  = RES_OK;
  assign done.result.flags = flags;
  assign done.result.bytes = total;

endmodule
