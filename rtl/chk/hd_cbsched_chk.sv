// =============================================================================
// hd_cbsched_chk.sv
// Ownership, ordering and handshake checks of hd_cbsched
// =============================================================================

module hd_cbsched_chk
  import hd_pkg::*;
  import hd_cbsched_pkg::*;
#(
    parameter  int unsigned NUM_CODERS = NUM_CODERS_DEF,
    localparam int unsigned LANE_IDX_W = (NUM_CODERS > 1) ? $clog2(NUM_CODERS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic live,
    input logic flush,

    // block state
    input hd_owner_e [ ROB_DEPTH-1:0]                        rob_owner,
    input logic      [     ROB_W-1:0]                        rob_head,
    input logic      [     ROB_W-1:0]                        rob_tail,
    input logic      [       ROB_W:0]                        rob_count,
    input logic                                              retire_fire,
    input logic                                              emit,
    input logic                                              pending_valid,
    input logic      [     ROB_W-1:0]                        pending_rob,
    input logic                                              assign_fire,
    input logic      [LANE_IDX_W-1:0]                        chosen_lane,
    input logic      [NUM_CODERS-1:0][LOAD_W-1:0]            lane_load,
    input logic      [NUM_CODERS-1:0][       1:0]            lane_count,
    input logic      [NUM_CODERS-1:0][       1:0][ROB_W-1:0] lane_rob,
    input logic      [NUM_CODERS-1:0][       1:0]            lane_started,
    input logic      [NUM_CODERS-1:0]                        lane_pop,
    input logic      [NUM_CODERS-1:0]                        lane_idle,
    input logic      [NUM_CODERS-1:0]                        fill_valid,
    input logic      [NUM_CODERS-1:0]                        lane_start_valid,
    input logic      [NUM_CODERS-1:0]                        lane_start_ready,

    // ports
    input logic                   arvalid,
    input logic                   arready,
    input logic      [ADDR_W-1:0] araddr,
    input logic      [       7:0] arlen,
    input logic                   rvalid,
    input logic                   rready,
    input logic                   rowrdy_valid,
    input logic                   rowrdy_ready,
    input logic                   done_valid,
    input logic                   done_ready,
    input hd_token_t              done_tok
);

  // ---------------------------------------------------------------------------
  // Derived views
  // ---------------------------------------------------------------------------

  // Wide enough for every queue entry of every lane, so a block held
  // twice can never wrap back to a count of one.
  localparam int unsigned REFS_W = $clog2(2 * NUM_CODERS + 1);

  logic      [ ROB_DEPTH-1:0][REFS_W-1:0] lane_refs;
  logic      [ ROB_DEPTH-1:0]             in_window;
  hd_owner_e [ ROB_DEPTH-1:0]             owner_q;
  logic      [NUM_CODERS-1:0][LOAD_W-1:0] load_q;
  logic      [NUM_CODERS-1:0][       1:0] count_q;
  logic      [NUM_CODERS-1:0]             least_loaded;
  logic                                   live_q;
  logic      [NUM_CODERS-1:0]             start_wait_q;
  logic                                   ar_wait_q;
  logic      [    ADDR_W-1:0]             araddr_q;
  logic      [           7:0]             arlen_q;
  logic                                   done_wait_q;
  hd_token_t                              done_tok_q;

  always_comb begin
    for (int e = 0; e < ROB_DEPTH; e++) begin
      lane_refs[e] = '0;
      for (int l = 0; l < NUM_CODERS; l++) begin
        for (int q = 0; q < 2; q++) begin
          if (32'(q) < 32'(lane_count[l]) && lane_rob[l][q] == ROB_W'(e)) begin
            lane_refs[e] = lane_refs[e] + REFS_W'(1);
          end
        end
      end
      in_window[e] = (32'(ROB_W'(32'(e) - 32'(rob_head))) < 32'(rob_count));
    end
  end

  // a flush empties every owner, so the step check restarts after it
  always_ff @(posedge clk) begin
    owner_q      <= rob_owner;
    load_q       <= lane_load;
    count_q      <= lane_count;
    live_q       <= live;
    start_wait_q <= lane_start_valid & ~lane_start_ready;
    ar_wait_q    <= arvalid && !arready;
    araddr_q     <= araddr;
    arlen_q      <= arlen;
    done_wait_q  <= done_valid && !done_ready;
    done_tok_q   <= done_tok;
  end

  // the chosen lane against every lane that had a free entry a clock earlier
  always_comb begin
    for (int l = 0; l < NUM_CODERS; l++) begin
      least_loaded[l] = (count_q[l] == 2'd2)
                      || (load_q[chosen_lane] < load_q[l])
                      || (load_q[chosen_lane] == load_q[l] && 32'(chosen_lane) <= l);
    end
  end

  // ---------------------------------------------------------------------------
  // Block ownership and completion
  // ---------------------------------------------------------------------------

  for (genvar e = 0; e < ROB_DEPTH; e++) begin : g_entry
    // a lane holds the block exactly when the block is marked as lane-owned
    a_lane_owner :
    assert property (@(posedge clk) disable iff (!rst_n || flush || !live)
      (lane_refs[e] == REFS_W'(rob_owner[e] == OWN_LANE)));

    // the scheduler holds at most the one block waiting for a lane
    a_sched_owner :
    assert property (@(posedge clk) disable iff (!rst_n || flush || !live)
      ((rob_owner[e] == OWN_SCHED) == (pending_valid && pending_rob == ROB_W'(e))));

    // a block is in flight exactly when it lies between head and tail
    a_window :
    assert property (@(posedge clk) disable iff (!rst_n || flush || !live)
      ((rob_owner[e] != OWN_FREE) == in_window[e]));

    // owners change only along free, scheduler, lane, reorder buffer, free
    a_owner_step :
    assert property (@(posedge clk) disable iff (!rst_n || flush || !live || !live_q)
      ((owner_q[e] == rob_owner[e])
       || (owner_q[e] == OWN_FREE && rob_owner[e] == OWN_SCHED)
       || (owner_q[e] == OWN_SCHED && rob_owner[e] == OWN_LANE)
       || (owner_q[e] == OWN_LANE && rob_owner[e] == OWN_ROB)
       || (owner_q[e] == OWN_ROB && rob_owner[e] == OWN_FREE)));
  end

  for (genvar l = 0; l < NUM_CODERS; l++) begin : g_lane
    // a completion retires the lane's head block, which the lane owns
    a_complete_once :
    assert property (@(posedge clk) disable iff (!rst_n || flush || !live)
      (!lane_pop[l] || (lane_count[l] != '0 && rob_owner[lane_rob[l][0]] == OWN_LANE)));

    // started entries are a prefix of the lane queue
    a_started :
    assert property (@(posedge clk) disable iff (!rst_n || flush) (lane_started[l] <= lane_count[l]));

    // the block buffer is written only while the lane is idle
    a_fill_idle :
    assert property (@(posedge clk) disable iff (!rst_n || flush) (!fill_valid[l] || lane_idle[l]));

    a_start_hold :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
      (!start_wait_q[l] || lane_start_valid[l]));

    // least-loaded rule, lowest index on a tie
    a_least_loaded :
    assert property (@(posedge clk) disable iff (!rst_n || flush || !live || !live_q)
      (!assign_fire || least_loaded[l]));
  end

  // ---------------------------------------------------------------------------
  // Reorder buffer and retire order
  // ---------------------------------------------------------------------------

  a_retire_head :
  assert property (@(posedge clk) disable iff (!rst_n || flush || !live)
    (!retire_fire || (rob_count != '0 && rob_owner[rob_head] == OWN_ROB)));

  a_rob_bound :
  assert property (@(posedge clk) disable iff (!rst_n) (32'(rob_count) <= ROB_DEPTH));

  a_emit_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush || !live)
    (!emit || (32'(rob_count) < ROB_DEPTH && rob_owner[rob_tail] == OWN_FREE)));

  a_assign_free :
  assert property (@(posedge clk) disable iff (!rst_n || flush || !live)
    (!assign_fire || lane_count[chosen_lane] != 2'd2));

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!ar_wait_q || (arvalid && araddr == araddr_q && arlen == arlen_q)));

  a_rready :
  assert property (@(posedge clk) disable iff (!rst_n || flush || !live) (!rvalid || rready));

  a_rowrdy_ready :
  assert property (@(posedge clk) disable iff (!rst_n || flush || !live)
    (!rowrdy_valid || rowrdy_ready));

  a_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    (!done_wait_q || (done_valid && done_tok == done_tok_q)));

  // ---------------------------------------------------------------------------
  // The same rules as sequences, for simulation only
  // ---------------------------------------------------------------------------

`ifndef FORMAL
  for (genvar e = 0; e < ROB_DEPTH; e++) begin : g_entry_seq
    s_lane_owner :
    assert property (@(posedge clk) disable iff (!rst_n || flush || !live)
      rob_owner[e] == OWN_LANE |-> lane_refs[e] == REFS_W'(1));

    s_step_free :
    assert property (@(posedge clk) disable iff (!rst_n || flush || !live)
      rob_owner[e] == OWN_FREE |=> rob_owner[e] inside {OWN_FREE, OWN_SCHED});

    s_step_sched :
    assert property (@(posedge clk) disable iff (!rst_n || flush || !live)
      rob_owner[e] == OWN_SCHED |=> rob_owner[e] inside {OWN_SCHED, OWN_LANE});

    s_step_lane :
    assert property (@(posedge clk) disable iff (!rst_n || flush || !live)
      rob_owner[e] == OWN_LANE |=> rob_owner[e] inside {OWN_LANE, OWN_ROB});

    s_step_rob :
    assert property (@(posedge clk) disable iff (!rst_n || flush || !live)
      rob_owner[e] == OWN_ROB |=> rob_owner[e] inside {OWN_ROB, OWN_FREE});
  end

  for (genvar l = 0; l < NUM_CODERS; l++) begin : g_lane_seq
    s_complete_once :
    assert property (@(posedge clk) disable iff (!rst_n || flush || !live)
      lane_pop[l] |-> rob_owner[lane_rob[l][0]] == OWN_LANE
                      ##1 rob_owner[$past(
        lane_rob[l][0]
    )] == OWN_ROB);

    s_start_hold :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
      lane_start_valid[l] && !lane_start_ready[l] |=> lane_start_valid[l]);
  end

  s_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ) && $stable(
      arlen
  ));

  s_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    done_valid && !done_ready |=> done_valid && $stable(
      done_tok
  ));
`endif

endmodule
