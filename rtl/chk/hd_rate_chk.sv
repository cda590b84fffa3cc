// =============================================================================
// hd_rate_chk.sv
// Assertions on the rate stage
// =============================================================================

module hd_rate_chk
  import hd_pkg::*;
  import hd_t2_pkg::*;
  import hd_rate_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                flush,
    input logic                                arvalid,
    input logic                                arready,
    input logic         [    ADDR_W-1:0]       araddr,
    input logic         [           7:0]       arlen,
    input logic                                rvalid,
    input logic                                rready,
    input logic                                beats_ready,
    input logic                                alloc_valid,
    input logic                                alloc_ready,
    input logic                                fill_valid,
    input logic                                fill_ready,
    input logic         [          43:0]       fill_record,
    input logic                                done_valid,
    input logic                                done_ready,
    input logic                                contrib_valid,
    input logic                                contrib_ready,
    input logic                                sweep_go,
    input logic                                sweep_running,
    input logic                                packet_valid,
    input logic                                pending_ready,
    input logic                                searching,
    input logic         [          16:0]       lo,
    input logic         [          16:0]       hi,
    input logic         [           1:0]       role_hi,
    input logic         [           1:0]       role_lo,
    input logic         [           1:0]       role_trial,
    input logic         [LAYERS_MAX-1:0]       searched,
    input logic         [LAYERS_MAX-1:0][16:0] threshold,
    input logic         [           1:0]       cache_wr_en,
    input logic         [           1:0][63:0] cache_wr_data,
    input logic         [   CACHE_W-1:0]       cache_wr_index,
    input logic         [     CACHE_W:0]       load_passes,
    input logic                                load_streamed,
    input logic                                load_start,
    input logic                                load_busy,
    input logic                                info_valid,
    input logic         [   BLOCK_W-1:0]       info_k,
    input logic         [     BLOCK_W:0]       blocks,
    input logic                                walk_tile,
    input logic                                walk_busy,
    input logic                                walk_valid,
    input logic                                walk_ready,
    input hd_coder_op_e                        walk_op,
    input logic         [   BLOCK_W-1:0]       walk_block,
    input logic                                ctrl_start,
    input logic                                compact
);

  // committed thresholds never rise from one searched layer to the next
  function automatic logic thresholds_fall(input logic [LAYERS_MAX-1:0] layers,
                                           input logic [LAYERS_MAX-1:0][16:0] values);
    logic ok;
    ok = 1'b1;
    for (int l = 1; l < int'(LAYERS_MAX); l++) begin
      if (layers[l] && values[l] > values[l-1]) ok = 1'b0;
    end
    return ok;
  endfunction

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  // ---------------------------------------------------------------------------
  // Port B reads
  // ---------------------------------------------------------------------------

  a_ar_hold :
  assert property (arvalid && !arready |=> arvalid && $stable(araddr) && $stable(arlen));
  a_ar_len :
  assert property (arvalid |-> arlen < 8'(AXI_LEN_MAX));
  a_ar_page :
  assert property (arvalid |-> (13'(araddr[11:0]) + ((13'(arlen) + 13'd1) << 4)) <= 13'd4096);
  a_r_taken :
  assert property (rvalid |-> rready && beats_ready);

  // ---------------------------------------------------------------------------
  // Allocation, fill records and completion
  // ---------------------------------------------------------------------------

  a_alloc_hold :
  assert property (alloc_valid && !alloc_ready |=> alloc_valid);
  a_fill_hold :
  assert property (fill_valid && !fill_ready |=> fill_valid && $stable(fill_record));
  a_fill_before_alloc :
  assert property (fill_valid |-> !alloc_valid);
  a_done_hold :
  assert property (done_valid && !done_ready |=> done_valid);
  a_contrib_hold :
  assert property (contrib_valid && !contrib_ready |=> contrib_valid);

  a_thresholds_fall :
  assert property (alloc_valid |-> thresholds_fall(searched, threshold));

  // ---------------------------------------------------------------------------
  // Pass cache
  // ---------------------------------------------------------------------------

  // A cached entry keeps 15 length bits and derives the hull bit from the
  // slope, so every entry written must fit that form.
  for (genvar i = 0; i < 2; i++) begin : g_cache
    a_cache_entry :
    assert property (cache_wr_en[i] |-> cache_wr_data[i][23:15] == '0 &&
                                         cache_wr_data[i][25] == (cache_wr_data[i][47:32] != '0));
  end

  // Entries go only to passes of the blocks summed so far, and none to a
  // tile beyond the cache.
  a_cache_in_tile :
  assert property (cache_wr_en[0] |-> !load_streamed &&
                   (CACHE_W + 1)'(cache_wr_index) + (CACHE_W + 1)'(cache_wr_en[1]) < load_passes);

  // ---------------------------------------------------------------------------
  // Layout walk beside the load
  // ---------------------------------------------------------------------------

  logic [BLOCKS_MAX-1:0] summary_written;
  logic [     BLOCK_W:0] summaries;
  logic                  layout_open;
  logic                  layout_ran;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      summary_written <= '0;
      summaries       <= '0;
      layout_open     <= 1'b0;
      layout_ran      <= 1'b0;
    end else begin
      if (load_start) begin
        summary_written <= '0;
        summaries       <= '0;
      end
      if (info_valid) begin
        summary_written[info_k] <= 1'b1;
        summaries               <= summaries + 1'b1;
      end
      if (walk_tile) begin
        layout_open <= 1'b1;
        layout_ran  <= 1'b0;
      end else if (layout_open && walk_busy) begin
        layout_ran <= 1'b1;
      end
      if (ctrl_start) begin
        layout_open <= 1'b0;
      end
    end
  end

  // summaries come in block order
  a_summary_order :
  assert property (info_valid |-> (BLOCK_W + 1)'(info_k) == summaries);

  // A layout operation reads the block's record, so its summary must have
  // been written in an earlier clock.
  a_layout_summary :
  assert property (walk_valid && walk_ready && walk_op == COP_LAYOUT |->
                   summary_written[walk_block]);

  // the layer sequence starts once the load and the layout walk have ended
  a_start_loaded :
  assert property (ctrl_start |-> !load_busy && summaries == blocks);
  a_start_laid_out :
  assert property (ctrl_start |-> layout_open && layout_ran && !walk_busy);

  // a layout operation waited for its summary
  c_layout_waits :
  cover property (load_busy && walk_op == COP_LAYOUT && !walk_valid && !summary_written[walk_block]);

  // ---------------------------------------------------------------------------
  // Sweeps
  // ---------------------------------------------------------------------------

  // a sweep starts only once the one before it has ended
  a_sweep_idle :
  assert property (sweep_go |-> !sweep_running);

  // the tile-parts are formed in the tally's bins while no sweep runs
  a_compact_idle :
  assert property (compact |-> !sweep_running && !sweep_go);

  // every opened packet finds room for its body count
  a_pending_room :
  assert property (packet_valid |-> pending_ready);

  // the search interval stays ordered and within the slope range
  a_interval :
  assert property (searching |-> lo <= hi && hi <= 17'h10000);

  // the three slots of a block always have three roles
  a_roles :
  assert property (role_hi != role_lo && role_hi != role_trial && role_lo != role_trial &&
                   role_hi != 2'd3 && role_lo != 2'd3 && role_trial != 2'd3);

  // after a clock of reset, no request or ready is raised
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> !arvalid && !rready && !alloc_valid);

endmodule
