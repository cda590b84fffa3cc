// =============================================================================
// hd_rate_chk.sv
// Assertions on the rate stage
// =============================================================================

module hd_rate_chk
  import hd_pkg::*;
  import hd_rate_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        flush,
    input logic                        arvalid,
    input logic                        arready,
    input logic [    ADDR_W-1:0]       araddr,
    input logic [           7:0]       arlen,
    input logic                        rvalid,
    input logic                        rready,
    input logic                        beats_ready,
    input logic                        alloc_valid,
    input logic                        alloc_ready,
    input logic                        fill_valid,
    input logic                        fill_ready,
    input logic [          43:0]       fill_record,
    input logic                        done_valid,
    input logic                        done_ready,
    input logic                        contrib_valid,
    input logic                        contrib_ready,
    input logic                        sweep_go,
    input logic                        sweep_running,
    input logic                        packet_valid,
    input logic                        pending_ready,
    input logic                        searching,
    input logic [          16:0]       lo,
    input logic [          16:0]       hi,
    input logic [           1:0]       role_hi,
    input logic [           1:0]       role_lo,
    input logic [           1:0]       role_trial,
    input logic [LAYERS_MAX-1:0]       searched,
    input logic [LAYERS_MAX-1:0][16:0] threshold,
    input logic [           1:0]       cache_wr_en,
    input logic [           1:0][63:0] cache_wr_data,
    input logic [   CACHE_W-1:0]       cache_wr_index,
    input logic [     CACHE_W:0]       load_passes,
    input logic                        load_streamed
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
  // Sweeps
  // ---------------------------------------------------------------------------

  // a sweep starts only once the one before it has ended
  a_sweep_idle :
  assert property (sweep_go |-> !sweep_running);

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
