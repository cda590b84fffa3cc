// =============================================================================
// hd_bpc_skip.sv
// Group skip vectors and next-group search of one pass
// =============================================================================

module hd_bpc_skip
  import hd_pkg::*;
  import hd_bpc_pkg::*;
#(
    parameter  hd_pass_e    KIND        = PASS_SIG,
    parameter  int unsigned CB_MAX_LOG2 = 6,
    localparam int unsigned GROUPS_MAX  = 1 << (CB_MAX_LOG2 - 2)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic [PLANE_W-1:0] plane,
    input logic [        7:0] stripes,
    input logic [        7:0] groups,
    input logic [        7:0] group,
    input logic               window_valid,
    input logic               active,

    // steps of the pass
    input logic plane_start,
    input logic stripe_step,
    input logic take_here,
    input logic take_below,
    input logic mark_new,

    // stripe summary read, four groups a word
    output logic                      sum_req,
    output logic [               7:0] sum_stripe,
    output logic [               1:0] sum_part,
    input  logic                      sum_grant,
    input  logic [SUMMARY_WORD_W-1:0] sum_data,

    output logic       fetched,
    output logic       next_found,
    output logic [7:0] next_group,
    output logic       need_next,
    output logic       need_first_next
);

  // ---------------------------------------------------------------------------
  // Summary vectors by group
  // ---------------------------------------------------------------------------

  logic [GROUPS_MAX-1:0] any_above;
  logic [GROUPS_MAX-1:0] any_here;
  logic [GROUPS_MAX-1:0] all_here;
  logic [GROUPS_MAX-1:0] any_below;
  logic [GROUPS_MAX-1:0] all_below;
  logic [GROUPS_MAX-1:0] new_above;
  logic [GROUPS_MAX-1:0] new_here;
  logic [GROUPS_MAX-1:0] fetched_any;
  logic [GROUPS_MAX-1:0] fetched_all;
  logic                  fetch_wait;
  logic [           7:0] fetch_stripe;
  logic [           1:0] issue_part;
  logic [           1:0] fill_part;
  logic [           1:0] last_part;
  logic                  issued_all;

  // The summary of the next stripe is fetched while this one is scanned, one
  // word of four groups a clock, as many words as the block has groups.
  assign last_part  = 2'((groups - 1'b1) >> 2);
  assign sum_req    = active && !fetched && !issued_all && (fetch_stripe < stripes);
  assign sum_stripe = fetch_stripe;
  assign sum_part   = issue_part;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      any_above    <= '0;
      any_here     <= '0;
      all_here     <= '0;
      any_below    <= '0;
      all_below    <= '0;
      new_above    <= '0;
      new_here     <= '0;
      fetched_any  <= '0;
      fetched_all  <= '0;
      fetched      <= 1'b0;
      fetch_wait   <= 1'b0;
      fetch_stripe <= '0;
      issue_part   <= '0;
      fill_part    <= '0;
      issued_all   <= 1'b0;
    end else begin
      fetch_wait <= sum_req && sum_grant;
      if (sum_req && sum_grant) begin
        fill_part <= issue_part;
        if (issue_part == last_part) begin
          issue_part <= '0;
          issued_all <= 1'b1;
        end else begin
          issue_part <= issue_part + 1'b1;
        end
      end
      if (fetch_wait) begin
        if (fill_part == last_part) begin
          fetched <= 1'b1;
        end
        for (int g = 0; g < GROUPS_MAX; g++) begin
          if (2'(g / SUMMARY_GROUPS) == fill_part) begin
            fetched_any[g] <= sum_data[(g%SUMMARY_GROUPS)*SUMMARY_W+NB_W+:NB_W] >
                NB_W'(plane) + 1'b1;
            fetched_all[g] <= sum_data[(g%SUMMARY_GROUPS)*SUMMARY_W+:NB_W] > NB_W'(plane) + 1'b1;
          end
        end
      end

      if (plane_start) begin
        fetched      <= 1'b0;
        issued_all   <= 1'b0;
        issue_part   <= '0;
        fetch_stripe <= '0;
        any_above    <= '0;
        new_above    <= '0;
        new_here     <= '0;
      end

      // the stripe below becomes this one for the significance pass, and new
      // significance of a column coded in the step clock goes with the stripe
      if (stripe_step) begin
        any_above <= any_here;
        new_above <= new_here | (mark_new ? GROUPS_MAX'(1) << group : '0);
        new_here  <= '0;
        if (KIND == PASS_SIG) begin
          any_here  <= any_below;
          all_here  <= all_below;
          any_below <= '0;
          all_below <= '0;
        end
      end

      if (take_here) begin
        any_here     <= fetched_any;
        all_here     <= fetched_all;
        any_below    <= '0;
        all_below    <= '0;
        fetched      <= 1'b0;
        issued_all   <= 1'b0;
        fetch_stripe <= fetch_stripe + 1'b1;
      end

      if (take_below) begin
        any_below    <= fetched_any;
        all_below    <= fetched_all;
        fetched      <= 1'b0;
        issued_all   <= 1'b0;
        fetch_stripe <= fetch_stripe + 1'b1;
      end

      if (mark_new && !stripe_step) begin
        for (int g = 0; g < GROUPS_MAX; g++) begin
          if (8'(g) == group) begin
            new_here[g] <= 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Groups to visit
  // ---------------------------------------------------------------------------

  logic [GROUPS_MAX-1:0] group_valid;
  logic [GROUPS_MAX-1:0] need;
  logic [GROUPS_MAX-1:0] near_sig;
  logic [GROUPS_MAX-1:0] need_after;

  always_comb begin
    for (int g = 0; g < GROUPS_MAX; g++) begin
      group_valid[g] = (8'(g) < groups);
    end
    near_sig = any_above | new_above | any_here | new_here | any_below;
    near_sig = near_sig | (near_sig << 1) | (near_sig >> 1);
    case (KIND)
      PASS_SIG: need = near_sig & ~all_here & group_valid;
      PASS_REF: need = any_here & group_valid;
      default:  need = ~all_here & group_valid;
    endcase
  end

  // first needed group at or after the search start
  always_comb begin
    logic [7:0] from;
    from = window_valid ? group + 1'b1 : 8'd0;
    for (int g = 0; g < GROUPS_MAX; g++) begin
      need_after[g] = need[g] && (8'(g) >= from);
    end
    next_found = 1'b0;
    next_group = '0;
    for (int g = GROUPS_MAX - 1; g >= 0; g--) begin
      if (need_after[g]) begin
        next_found = 1'b1;
        next_group = 8'(g);
      end
    end
  end

  // First group of the next stripe, from the vectors that a stripe step
  // would load, so a preloaded group is entered only when it is visited.
  always_comb begin
    logic [1:0] near_next;
    logic [1:0] below_next;
    below_next = (fetched && (KIND != PASS_SIG || take_below)) ? fetched_any[1:0] : 2'b00;
    near_next  = any_here[1:0] | new_here[1:0] | any_below[1:0] | below_next;
    if (mark_new && group == 8'd0) begin
      near_next[0] = 1'b1;
    end
    if (mark_new && group == 8'd1) begin
      near_next[1] = 1'b1;
    end
    case (KIND)
      PASS_SIG: need_first_next = (|near_next) && !all_below[0];
      PASS_REF: need_first_next = fetched && fetched_any[0];
      default:  need_first_next = fetched && !fetched_all[0];
    endcase
  end

  always_comb begin
    need_next = 1'b0;
    for (int g = 0; g < GROUPS_MAX; g++) begin
      if (8'(g) == group + 1'b1) begin
        need_next = need[g];
      end
    end
  end

endmodule
