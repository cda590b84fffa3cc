// =============================================================================
// hd_bpc_summary.sv
// Stripe summary words from the block scan
// =============================================================================

module hd_bpc_summary
  import hd_pkg::*;
  import hd_bpc_pkg::*;
#(
    parameter  int unsigned CB_MAX_LOG2  = 6,
    parameter  int unsigned SUMMARY_AW   = 8,
    localparam int unsigned STRIPE_IDX_W = CB_MAX_LOG2 - 2,
    localparam int unsigned PART_W       = CB_MAX_LOG2 - 4
) (
    input logic clk,

    // four rows of one scanned group as the banks return them, read a clock
    // before, and the row of the stripe each bank holds
    input logic [3:0][AXI_DATA_W-1:0] bank_rows,
    input logic [3:0][           1:0] bank_row,
    input logic [7:0]                 scan_stripe,
    input logic [7:0]                 scan_group,
    input logic                       save_take,

    // block configuration
    input logic [6:0] width,
    input logic [6:0] height,
    input logic [7:0] groups,
    input logic [4:0] roi_shift,

    output logic [          NB_W-1:0] save_max,
    output logic                      sum_wr_en,
    output logic [    SUMMARY_AW-1:0] sum_wr_addr,
    output logic [SUMMARY_WORD_W-1:0] sum_wr_data
);

  // ---------------------------------------------------------------------------
  // Level merge
  // ---------------------------------------------------------------------------

  // Counts are merged as thermometer codes, an OR for the largest and an AND
  // for the smallest, to avoid a chain of sixteen comparators. ROI samples
  // are merged apart and shifted once, which gives the same codes because a
  // shift distributes over both. The merge does not depend on the order of
  // the rows, so the rows are taken in bank order.
  localparam int unsigned COUNT_MAX = (1 << NB_W) - 1;

  logic [    MAG_W-1:0] bg_any;
  logic [    MAG_W-1:0] bg_all;
  logic [    MAG_W-1:0] roi_any;
  logic [    MAG_W-1:0] roi_all;
  logic                 bg_seen;
  logic                 roi_seen;
  logic [COUNT_MAX-1:0] scan_any;
  logic [COUNT_MAX-1:0] scan_all;
  logic [     NB_W-1:0] scan_max;
  logic [     NB_W-1:0] scan_min;

  always_comb begin
    bg_any   = '0;
    bg_all   = '1;
    roi_any  = '0;
    roi_all  = '1;
    bg_seen  = 1'b0;
    roi_seen = 1'b0;
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        logic [COEF_W-1:0] word;
        logic [ MAG_W-1:0] levels;
        logic              in_block;
        word = bank_rows[i][32*j+:32];
        for (int t = 0; t < MAG_W; t++) begin
          levels[t] = |(word[MAG_W-1:0] >> t);
        end
        in_block = (10'({scan_stripe, 2'b00}) + 10'(bank_row[i]) < 10'(height)) &&
            (10'({scan_group, 2'b00}) + 10'(j) < 10'(width));
        if (in_block && word[COEF_ROI_BIT]) begin
          roi_any  = roi_any | levels;
          roi_all  = roi_all & levels;
          roi_seen = 1'b1;
        end
        if (in_block && !word[COEF_ROI_BIT]) begin
          bg_any  = bg_any | levels;
          bg_all  = bg_all & levels;
          bg_seen = 1'b1;
        end
      end
    end
  end

  always_comb begin
    logic [COUNT_MAX-1:0] below_shift;
    below_shift = ~({COUNT_MAX{1'b1}} << roi_shift);
    scan_any = COUNT_MAX'(bg_any) | (COUNT_MAX'(roi_any) << roi_shift) |
        (roi_any[0] ? below_shift : '0);
    scan_all = '1;
    if (bg_seen) begin
      scan_all = scan_all & COUNT_MAX'(bg_all);
    end
    if (roi_seen) begin
      scan_all = scan_all & ((COUNT_MAX'(roi_all) << roi_shift) | (roi_all[0] ? below_shift : '0));
    end
    scan_max = '0;
    scan_min = '0;
    for (int t = 0; t < COUNT_MAX; t++) begin
      if (scan_any[t] && (t == COUNT_MAX - 1 || !scan_any[t+1])) scan_max |= NB_W'(t + 1);
      if (scan_all[t] && (t == COUNT_MAX - 1 || !scan_all[t+1])) scan_min |= NB_W'(t + 1);
    end
  end

  // ---------------------------------------------------------------------------
  // Summary line
  // ---------------------------------------------------------------------------

  // Four groups of a stripe are collected and written as one word
  logic [  STRIPE_IDX_W-1:0] save_stripe;
  logic [               7:0] save_group;
  logic [          NB_W-1:0] save_min;
  logic [SUMMARY_WORD_W-1:0] sum_line;
  logic [SUMMARY_WORD_W-1:0] sum_line_next;

  // The counts are registered before they reach the summary line and the top
  // plane, because the bank macros' clock-to-output delay leaves no room for
  // the compare behind the level logic.
  always_ff @(posedge clk) begin
    save_stripe <= STRIPE_IDX_W'(scan_stripe);
    save_group  <= scan_group;
    save_max    <= scan_max;
    save_min    <= scan_min;
  end

  always_comb begin
    sum_line_next = (save_group[1:0] == 2'd0) ? '0 : sum_line;
    for (int g = 0; g < SUMMARY_GROUPS; g++) begin
      if (2'(g) == save_group[1:0]) begin
        sum_line_next[g*SUMMARY_W+:SUMMARY_W] = {save_max, save_min};
      end
    end
    sum_wr_en   = save_take && ((save_group[1:0] == 2'd3) || (save_group + 1'b1 == groups));
    sum_wr_addr = SUMMARY_AW'((32'(save_stripe) << PART_W) | 32'(save_group[7:2]));
    sum_wr_data = sum_line_next;
  end

  always_ff @(posedge clk) begin
    if (save_take) begin
      sum_line <= sum_line_next;
    end
  end

endmodule
