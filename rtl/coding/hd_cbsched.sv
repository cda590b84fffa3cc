// =============================================================================
// hd_cbsched.sv
// Code-block readiness, dispatch, fetch and in-order retire
// =============================================================================

module hd_cbsched
  import hd_pkg::*;
  import hd_geom_pkg::*;
  import hd_cbsched_pkg::*;
#(
    parameter  int unsigned NUM_CODERS  = NUM_CODERS_DEF,
    // The block size comes from each descriptor. The parameter is kept so
    // every coding unit takes the same build parameters.
    /* verilator lint_off UNUSEDPARAM */
    parameter  int unsigned CB_MAX_LOG2 = CB_MAX_LOG2_DEF,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned LANE_IDX_W  = (NUM_CODERS > 1) ? $clog2(NUM_CODERS) : 1,
    localparam int unsigned GROUPS      = (NUM_CODERS + 3) / 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    hd_job_if.unit      job,
    hd_rowrdy_if.dst    rowrdy,
    hd_axi_rd_if.client axi,
    hd_lane_if.sched    lanes [NUM_CODERS],
    hd_done_if.unit     done
);

  localparam int unsigned TABLE_DEPTH = TILE_SLOTS * TILE_BANDS;
  localparam int unsigned TABLE_ADDR_W = $clog2(TABLE_DEPTH);

  typedef enum logic [1:0] {
    NEXT_WAIT,
    NEXT_FETCH,
    NEXT_START
  } next_state_e;

  logic live;
  logic out_of_reset;

  // Ports open one clock after reset ends and close as soon as rst_n falls.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  assign live = rst_n && out_of_reset;

  // ---------------------------------------------------------------------------
  // Lane bundles to flat arrays
  // ---------------------------------------------------------------------------

  logic         [NUM_CODERS-1:0] lane_idle;
  logic         [NUM_CODERS-1:0] lane_start_ready;
  logic         [NUM_CODERS-1:0] lane_done_valid;
  logic         [NUM_CODERS-1:0] lane_start_valid;
  hd_blk_done_t                  lane_done        [NUM_CODERS];
  hd_blk_t                       blk_hold         [NUM_CODERS];
  logic         [NUM_CODERS-1:0] fill_valid;
  logic         [           9:0] fill_addr;
  logic         [AXI_DATA_W-1:0] fill_data;

  for (genvar l = 0; l < NUM_CODERS; l++) begin : g_lane_bus
    assign lane_idle[l]         = lanes[l].idle;
    assign lane_start_ready[l]  = lanes[l].start_ready;
    assign lane_done_valid[l]   = lanes[l].done_valid;
    assign lane_done[l]         = lanes[l].done;
    assign lanes[l].fill_valid  = fill_valid[l] && live;
    assign lanes[l].fill_addr   = fill_addr;
    assign lanes[l].fill_data   = fill_data;
    assign lanes[l].start_valid = lane_start_valid[l] && live;
    assign lanes[l].blk         = blk_hold[l];
    assign lanes[l].done_ready  = live;
  end

  // ---------------------------------------------------------------------------
  // Block state
  // ---------------------------------------------------------------------------

  hd_owner_e   [ ROB_DEPTH-1:0]                         rob_owner;
  logic        [ ROB_DEPTH-1:0][SLOT_W-1:0]             rob_slot;
  logic        [ ROB_DEPTH-1:0]                         rob_area;
  logic        [     ROB_W-1:0]                         rob_head;
  logic        [     ROB_W-1:0]                         rob_tail;
  logic        [       ROB_W:0]                         rob_count;
  logic                                                 retire_fire;
  logic        [     ROB_W-1:0]                         blk_rd_addr;
  logic                                                 blk_rd_en;
  hd_blk_t                                              blk_rd_data;
  hd_blk_t                                              lane_blk;

  logic                                                 pending_valid;
  logic        [     ROB_W-1:0]                         pending_rob;
  logic        [    LOAD_W-1:0]                         pending_samples;

  logic        [NUM_CODERS-1:0][LOAD_W-1:0]             lane_load;
  logic        [NUM_CODERS-1:0][       1:0]             lane_count;
  logic        [NUM_CODERS-1:0][       1:0][ ROB_W-1:0] lane_rob;
  logic        [NUM_CODERS-1:0][       1:0][LOAD_W-1:0] lane_samples;
  logic        [NUM_CODERS-1:0]                         lane_push;
  logic        [NUM_CODERS-1:0]                         lane_pop;
  logic        [NUM_CODERS-1:0][       1:0]             lane_started;
  logic        [NUM_CODERS-1:0]                         lane_has_next;
  logic        [NUM_CODERS-1:0][ ROB_W-1:0]             lane_next_rob;
  next_state_e                                          next_state          [NUM_CODERS];

  logic                                                 fetch_begin;
  logic        [LANE_IDX_W-1:0]                         fetch_lane;
  logic                                                 fetch_read;
  logic                                                 req_valid;
  logic                                                 req_ready;
  logic        [LANE_IDX_W-1:0]                         req_lane;
  logic        [    ADDR_W-1:0]                         req_addr;
  logic        [           6:0]                         req_width;
  logic        [           6:0]                         req_height;
  logic        [           2:0]                         req_xcb;
  logic                                                 fill_done;
  logic        [LANE_IDX_W-1:0]                         fill_done_lane;

  // ---------------------------------------------------------------------------
  // Tile contexts, one per slot
  // ---------------------------------------------------------------------------

  hd_ctx_t                                              ctx                 [TILE_SLOTS];
  logic        [TILE_SLOTS-1:0]                         ctx_valid;
  logic        [TILE_SLOTS-1:0]                         setup_done;
  logic        [TILE_SLOTS-1:0]                         tile_end_seen;
  logic        [TILE_SLOTS-1:0]                         all_dispatched;
  logic        [TILE_SLOTS-1:0]                         area_flag;
  logic        [TILE_SLOTS-1:0][ BLOCK_W:0]             dispatched;
  logic        [TILE_SLOTS-1:0][ BLOCK_W:0]             retired;

  logic                                                 job_fire;
  logic        [    SLOT_W-1:0]                         job_slot;
  logic                                                 dispatch_push_ready;
  logic                                                 retire_push_ready;
  logic                                                 dispatch_valid;
  logic        [    SLOT_W-1:0]                         dispatch_slot;
  logic                                                 dispatch_pop;
  logic                                                 retire_valid;
  logic        [    SLOT_W-1:0]                         retire_slot;
  logic                                                 done_fire;

  logic                                                 setup_start;
  logic                                                 setup_busy;
  logic                                                 setup_active;
  logic        [    SLOT_W-1:0]                         setup_slot;
  hd_job_t                                              setup_job;
  logic                                                 entry_valid;
  logic        [   TBAND_W-1:0]                         entry_index;
  logic        [     TBAND_W:0]                         setup_written;
  logic                                                 band_open;
  hd_sband_t                                            entry;

  function automatic logic [4:0] stride_log2(input logic [23:0] stride);
    logic [4:0] result;
    result = '0;
    for (int bit_index = 0; bit_index < 24; bit_index++) begin
      if (stride[bit_index]) begin
        result = 5'(bit_index);
      end
    end
    return result;
  endfunction

  assign job_slot = job.tok.slot;
  assign job.ready = live && !flush && (32'(job_slot) < TILE_SLOTS) && !ctx_valid[job_slot]
                   && !setup_busy && !setup_active && dispatch_push_ready && retire_push_ready;
  assign job_fire = job.valid && job.ready;
  assign setup_start = job_fire;

  always_ff @(posedge clk) begin
    if (job_fire) begin
      setup_job                  <= job.job;
      setup_slot                 <= job_slot;
      ctx[job_slot].tile         <= '{job.job.tx0, job.job.ty0, job.job.tx1, job.job.ty1};
      ctx[job_slot].tok          <= job.tok;
      ctx[job_slot].coef_base    <= job.layout.base;
      ctx[job_slot].coef_shift   <= stride_log2(job.layout.coef_stride);
      ctx[job_slot].code_base    <= job.layout.code_base;
      ctx[job_slot].code_stride  <= job.layout.code_stride;
      ctx[job_slot].table_base   <= job.layout.table_base;
      ctx[job_slot].table_stride <= job.layout.table_stride;
      for (int c = 0; c < COMPS_MAX; c++) begin
        ctx[job_slot].comp[c].levels       <= job.job.comp[c].levels;
        ctx[job_slot].comp[c].xcb          <= job.job.comp[c].xcb;
        ctx[job_slot].comp[c].ycb          <= job.job.comp[c].ycb;
        ctx[job_slot].comp[c].precincts    <= job.job.comp[c].precincts;
        ctx[job_slot].comp[c].style        <= job.job.comp[c].style;
        ctx[job_slot].comp[c].irreversible <= job.job.comp[c].irreversible;
        ctx[job_slot].comp[c].roi_shift    <= job.job.comp[c].roi_shift[4:0];
      end
    end
  end

  hd_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(TILE_SLOTS)
  ) u_dispatch_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (job_fire),
      .in_ready (dispatch_push_ready),
      .in_data  (job_slot),
      .out_valid(dispatch_valid),
      .out_ready(dispatch_pop),
      .out_data (dispatch_slot),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  hd_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(TILE_SLOTS)
  ) u_retire_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (job_fire),
      .in_ready (retire_push_ready),
      .in_data  (job_slot),
      .out_valid(retire_valid),
      .out_ready(done_fire),
      .out_data (retire_slot),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------------
  // Band table
  // ---------------------------------------------------------------------------

  logic                         table_rd_en;
  logic      [TABLE_ADDR_W-1:0] table_rd_addr;
  hd_sband_t                    table_rd_data;

  hd_cbsched_bands u_bands (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .start      (setup_start),
      .job        (setup_job),
      .busy       (setup_busy),
      .entry_valid(entry_valid),
      .entry_index(entry_index),
      .entry      (entry)
  );

  hd_ram_2p #(
      .WIDTH($bits(hd_sband_t)),
      .DEPTH(TABLE_DEPTH)
  ) u_band_table (
      .clk    (clk),
      .rd_en  (table_rd_en),
      .rd_addr(table_rd_addr),
      .rd_data(table_rd_data),
      .wr_en  (entry_valid),
      .wr_addr(TABLE_ADDR_W'({setup_slot, entry_index})),
      .wr_data(entry),
      .wr_mask({$bits(hd_sband_t) {1'b1}})
  );

  // The walk starts one clock after the job is taken, when setup_job holds it.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      setup_active <= 1'b0;
    end else if (job_fire) begin
      setup_active <= 1'b1;
    end else if (setup_active && !setup_busy) begin
      setup_active <= 1'b0;
    end
  end

  // Entries written so far. A band can be expanded once its entry is in the
  // table, so dispatch never waits for the rest of the walk.
  always_ff @(posedge clk) begin
    if (!rst_n || flush || job_fire) begin
      setup_written <= '0;
    end else if (entry_valid) begin
      setup_written <= setup_written + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Block-row readiness
  // ---------------------------------------------------------------------------

  logic [TILE_SLOTS-1:0][TILE_BANDS-1:0][ROWS_W-1:0] ready_rows;
  logic [TILE_SLOTS-1:0][TILE_BANDS-1:0][ROWS_W-1:0] next_row;
  logic                                              report_fire;
  logic [   TBAND_W-1:0]                             report_band;
  logic                                              take_row;
  logic [   TBAND_W-1:0]                             take_band;
  logic [TILE_BANDS-1:0]                             waiting;
  logic                                              any_waiting;
  logic [   TBAND_W-1:0]                             first_waiting;

  assign rowrdy.ready = live;
  assign report_fire  = rowrdy.valid && rowrdy.ready;
  assign report_band  = {rowrdy.comp, qcd_index(rowrdy.res, rowrdy.band)};

  always_comb begin
    any_waiting   = 1'b0;
    first_waiting = '0;
    for (int b = 0; b < TILE_BANDS; b++) begin
      waiting[b] = (ready_rows[dispatch_slot][b] != '0);
    end
    for (int b = TILE_BANDS - 1; b >= 0; b--) begin
      if (waiting[b]) begin
        any_waiting   = 1'b1;
        first_waiting = TBAND_W'(b);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      ready_rows    <= '0;
      next_row      <= '0;
      tile_end_seen <= '0;
    end else begin
      // a report and a take of the same band cancel
      if (report_fire && !(take_row && rowrdy.slot == dispatch_slot && report_band == take_band)) begin
        ready_rows[rowrdy.slot][report_band] <= ready_rows[rowrdy.slot][report_band] + 1'b1;
      end
      if (take_row && !(report_fire && rowrdy.slot == dispatch_slot && report_band == take_band)) begin
        ready_rows[dispatch_slot][take_band] <= ready_rows[dispatch_slot][take_band] - 1'b1;
      end
      if (take_row) begin
        next_row[dispatch_slot][take_band] <= next_row[dispatch_slot][take_band] + 1'b1;
      end
      if (report_fire && rowrdy.tile_end) begin
        tile_end_seen[rowrdy.slot] <= 1'b1;
      end
      if (done_fire) begin
        next_row[retire_slot]      <= '0;
        tile_end_seen[retire_slot] <= 1'b0;
      end
    end
  end

  assign band_open = setup_done[dispatch_slot]
                   || (setup_active && setup_slot == dispatch_slot
                       && (TBAND_W + 1)'(first_waiting) < setup_written);

  // ---------------------------------------------------------------------------
  // Expansion of a ready block row into blocks
  // ---------------------------------------------------------------------------

  logic                 emit_ready;
  logic                 emit;
  hd_blk_t              emit_blk;
  logic    [LOAD_W-1:0] emit_samples;

  assign take_band     = first_waiting;
  assign table_rd_en   = take_row;
  assign table_rd_addr = TABLE_ADDR_W'({dispatch_slot, first_waiting});

  hd_cbsched_expand u_expand (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .dctx         (ctx[dispatch_slot]),
      .tile_open    (dispatch_valid && band_open && !all_dispatched[dispatch_slot]),
      .tile_reported(tile_end_seen[dispatch_slot]),
      .any_waiting  (any_waiting),
      .first_waiting(first_waiting),
      .waiting_row  (next_row[dispatch_slot][first_waiting]),
      .table_rd_data(table_rd_data),
      .take_row     (take_row),
      .dispatch_pop (dispatch_pop),
      .emit_ready   (emit_ready),
      .emit         (emit),
      .emit_blk     (emit_blk),
      .emit_samples (emit_samples)
  );

  // ---------------------------------------------------------------------------
  // Dispatch bookkeeping per tile
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      ctx_valid      <= '0;
      setup_done     <= '0;
      all_dispatched <= '0;
      area_flag      <= '0;
      dispatched     <= '0;
      retired        <= '0;
    end else begin
      if (job_fire) begin
        ctx_valid[job_slot]      <= 1'b1;
        setup_done[job_slot]     <= 1'b0;
        all_dispatched[job_slot] <= 1'b0;
        area_flag[job_slot]      <= 1'b0;
        dispatched[job_slot]     <= '0;
        retired[job_slot]        <= '0;
      end
      if (setup_active && !setup_busy && !job_fire) begin
        setup_done[setup_slot] <= 1'b1;
      end
      if (dispatch_pop) begin
        all_dispatched[dispatch_slot] <= 1'b1;
      end
      if (emit) begin
        dispatched[dispatch_slot] <= dispatched[dispatch_slot] + 1'b1;
      end
      if (retire_fire) begin
        retired[rob_slot[rob_head]] <= retired[rob_slot[rob_head]] + 1'b1;
        if (rob_area[rob_head]) begin
          area_flag[rob_slot[rob_head]] <= 1'b1;
        end
      end
      if (done_fire) begin
        ctx_valid[retire_slot] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reorder buffer
  // ---------------------------------------------------------------------------


  assign emit_ready  = (rob_count != (ROB_W + 1)'(ROB_DEPTH)) && !pending_valid;
  assign retire_fire = (rob_count != '0) && (rob_owner[rob_head] == OWN_ROB);

  hd_ram_2p #(
      .WIDTH($bits(hd_blk_t)),
      .DEPTH(ROB_DEPTH)
  ) u_blk_store (
      .clk    (clk),
      .rd_en  (blk_rd_en),
      .rd_addr(blk_rd_addr),
      .rd_data(blk_rd_data),
      .wr_en  (emit),
      .wr_addr(rob_tail),
      .wr_data(emit_blk),
      .wr_mask({$bits(hd_blk_t) {1'b1}})
  );

  // ---------------------------------------------------------------------------
  // Lane choice over two clocks
  // ---------------------------------------------------------------------------

  // The winner of each group of four lanes is registered in the first clock
  // and the final winner takes the block in the second, so the loads compared
  // are one clock old. A completion meanwhile can only free room.
  logic                                  groups_valid;
  logic [    GROUPS-1:0]                 group_found;
  logic [    GROUPS-1:0][LANE_IDX_W-1:0] group_lane;
  logic [    GROUPS-1:0][    LOAD_W-1:0] group_load;
  logic [    GROUPS-1:0]                 group_found_d;
  logic [    GROUPS-1:0][LANE_IDX_W-1:0] group_lane_d;
  logic [    GROUPS-1:0][    LOAD_W-1:0] group_load_d;
  logic                                  choose;
  logic [LANE_IDX_W-1:0]                 chosen_lane;
  logic [    LOAD_W-1:0]                 chosen_load;
  logic                                  assign_fire;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_found_d[g] = 1'b0;
      group_lane_d[g]  = '0;
      group_load_d[g]  = '0;
      for (int i = 0; i < 4; i++) begin
        if (4 * g + i < NUM_CODERS) begin
          if (lane_count[4*g+i] != 2'd2
              && (!group_found_d[g] || lane_load[4*g+i] < group_load_d[g])) begin
            group_found_d[g] = 1'b1;
            group_lane_d[g]  = LANE_IDX_W'(4 * g + i);
            group_load_d[g]  = lane_load[4*g+i];
          end
        end
      end
    end
  end

  always_comb begin
    choose      = 1'b0;
    chosen_lane = '0;
    chosen_load = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (group_found[g] && (!choose || group_load[g] < chosen_load)) begin
        choose      = 1'b1;
        chosen_lane = group_lane[g];
        chosen_load = group_load[g];
      end
    end
  end

  assign assign_fire = pending_valid && groups_valid && choose;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      groups_valid <= 1'b0;
    end else begin
      groups_valid <= pending_valid && !groups_valid && (group_found_d != '0);
    end
  end

  always_ff @(posedge clk) begin
    group_found <= group_found_d;
    group_lane  <= group_lane_d;
    group_load  <= group_load_d;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pending_valid <= 1'b0;
    end else if (emit) begin
      pending_valid   <= 1'b1;
      pending_rob     <= rob_tail;
      pending_samples <= emit_samples;
    end else if (assign_fire) begin
      pending_valid <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Lane queues
  // ---------------------------------------------------------------------------

  // Entries below lane_started have been started and wait for completion. The
  // next entry is fetched as soon as the lane's passes have left its block
  // buffer (lane_idle), while the lane still finishes the blocks before it.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      lane_count   <= '0;
      lane_load    <= '0;
      lane_started <= '0;
      for (int l = 0; l < NUM_CODERS; l++) begin
        next_state[l] <= NEXT_WAIT;
      end
    end else begin
      for (int l = 0; l < NUM_CODERS; l++) begin
        lane_load[l] <= lane_load[l] + (lane_push[l] ? pending_samples : '0)
                      - (lane_pop[l] ? lane_samples[l][0] : '0);
        lane_count[l] <= lane_count[l] + 2'(lane_push[l]) - 2'(lane_pop[l]);
        lane_started[l] <= lane_started[l] + 2'(lane_start_valid[l] && lane_start_ready[l])
                         - 2'(lane_pop[l]);
        if (lane_pop[l]) begin
          lane_rob[l][0]     <= lane_rob[l][1];
          lane_samples[l][0] <= lane_samples[l][1];
        end
        if (lane_push[l]) begin
          if (lane_count[l] - 2'(lane_pop[l]) == 2'd0) begin
            lane_rob[l][0]     <= pending_rob;
            lane_samples[l][0] <= pending_samples;
          end else begin
            lane_rob[l][1]     <= pending_rob;
            lane_samples[l][1] <= pending_samples;
          end
        end
        if (fetch_begin && fetch_lane == LANE_IDX_W'(l)) begin
          next_state[l] <= NEXT_FETCH;
        end
        if (fill_done && fill_done_lane == LANE_IDX_W'(l)) begin
          next_state[l] <= NEXT_START;
        end
        if (lane_start_valid[l] && lane_start_ready[l]) begin
          next_state[l] <= NEXT_WAIT;
        end
      end
    end
  end

  for (genvar l = 0; l < NUM_CODERS; l++) begin : g_lane_state
    assign lane_push[l] = assign_fire && (chosen_lane == LANE_IDX_W'(l));
    assign lane_pop[l] = lane_done_valid[l] && live && (lane_count[l] != '0)
                       && (lane_started[l] != '0);
    assign lane_has_next[l] = (lane_count[l] > lane_started[l]);
    assign lane_next_rob[l] = lane_rob[l][lane_started[l][0]];
    assign lane_start_valid[l] = lane_has_next[l] && (next_state[l] == NEXT_START);
  end

  // ---------------------------------------------------------------------------
  // Fetch start
  // ---------------------------------------------------------------------------


  always_comb begin
    fetch_begin = 1'b0;
    fetch_lane  = '0;
    for (int l = NUM_CODERS - 1; l >= 0; l--) begin
      if (lane_has_next[l] && next_state[l] == NEXT_WAIT && lane_idle[l]) begin
        fetch_begin = 1'b1;
        fetch_lane  = LANE_IDX_W'(l);
      end
    end
    fetch_begin = fetch_begin && !fetch_read && !req_valid;
  end

  assign blk_rd_en   = fetch_begin;
  assign blk_rd_addr = lane_next_rob[fetch_lane];

  // The lane reads row r of its buffer at beat r << (xcb - 2). A block with
  // xcb' under 2 is fetched one beat a row, so it is started with xcb 2.
  always_comb begin
    lane_blk = blk_rd_data;
    if (blk_rd_data.xcb < 3'd2) begin
      lane_blk.xcb = 3'd2;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      fetch_read <= 1'b0;
      req_valid  <= 1'b0;
    end else begin
      fetch_read <= fetch_begin;
      if (fetch_read) begin
        req_valid <= 1'b1;
      end else if (req_ready) begin
        req_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_begin) begin
      req_lane <= fetch_lane;
    end
    if (fetch_read) begin
      req_addr           <= blk_rd_data.coef_addr;
      req_width          <= blk_rd_data.width;
      req_height         <= blk_rd_data.height;
      req_xcb            <= blk_rd_data.xcb;
      blk_hold[req_lane] <= lane_blk;
    end
  end

  hd_cbsched_fetch #(
      .NUM_CODERS(NUM_CODERS)
  ) u_fetch (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .req_valid     (req_valid),
      .req_ready     (req_ready),
      .req_lane      (req_lane),
      .req_addr      (req_addr),
      .req_width     (req_width),
      .req_height    (req_height),
      .req_xcb       (req_xcb),
      .axi           (axi),
      .fill_valid    (fill_valid),
      .fill_addr     (fill_addr),
      .fill_data     (fill_data),
      .fill_done     (fill_done),
      .fill_done_lane(fill_done_lane)
  );

  // ---------------------------------------------------------------------------
  // Ownership, retire and tile completion
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      rob_owner <= {ROB_DEPTH{OWN_FREE}};
      rob_head  <= '0;
      rob_tail  <= '0;
      rob_count <= '0;
    end else begin
      if (emit) begin
        rob_owner[rob_tail] <= OWN_SCHED;
        rob_slot[rob_tail]  <= dispatch_slot;
        rob_area[rob_tail]  <= 1'b0;
        rob_tail            <= rob_tail + 1'b1;
      end
      if (assign_fire) begin
        rob_owner[pending_rob] <= OWN_LANE;
      end
      for (int l = 0; l < NUM_CODERS; l++) begin
        if (lane_pop[l]) begin
          rob_owner[lane_rob[l][0]] <= OWN_ROB;
          rob_area[lane_rob[l][0]]  <= lane_done[l].area_overflow;
        end
      end
      if (retire_fire) begin
        rob_owner[rob_head] <= OWN_FREE;
        rob_head            <= rob_head + 1'b1;
      end
      rob_count <= rob_count + (ROB_W + 1)'(emit) - (ROB_W + 1)'(retire_fire);
    end
  end

  assign done.valid = live && retire_valid && all_dispatched[retire_slot]
                    && (retired[retire_slot] == dispatched[retire_slot]);
  assign done_fire = done.valid && done.ready;
  assign done.tok = ctx[retire_slot].tok;
  always_comb begin
    done.result                           = '0;
    done.result.code                      = RES_OK;
    done.result.flags[FLAG_AREA_OVERFLOW] = area_flag[retire_slot];
  end

endmodule
