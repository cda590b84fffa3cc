// =============================================================================
// hd_bpc_window.sv
// Sample window of one pass engine
// =============================================================================

module hd_bpc_window
  import hd_pkg::*;
  import hd_bpc_pkg::*;
#(
    parameter hd_pass_e KIND = PASS_SIG
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // position and block configuration
    input logic [        7:0] stripe,
    input logic [PLANE_W-1:0] plane,
    input logic [        6:0] width,
    input logic [        6:0] height,

    // bank reads of the three slots and of the preload
    input logic           [           2:0][   WIN_ROWS-1:0] load_inflight,
    input logic           [           2:0][            7:0] load_group,
    input logic           [  WIN_ROWS-1:0]                  preload_inflight,
    input logic           [  WIN_ROWS-1:0]                  rd_grant,
    input logic           [  WIN_ROWS-1:0][READ_BANK_W-1:0] rd_bank,
    input hd_bpc_sample_t [READ_BANKS-1:0][            3:0] sample_data,
    input logic           [READ_BANKS-1:0][      ETA_W-1:0] eta_data,

    // window moves
    input logic       step_now,
    input logic       enter_far,
    input logic       right_ahead,
    input logic       window_shift,
    input logic       preload_step,
    input logic       eta_write,
    input logic [3:0] eta_column,
    input logic [3:0] column_eta,

    // columns of the coded position and columns with something to code
    input  logic           [         1:0]      column_pick,
    input  logic                               last_group,
    output hd_bpc_sample_t [WIN_ROWS-1:0]      left_col,
    output hd_bpc_sample_t [WIN_ROWS-1:0]      here_col,
    output hd_bpc_sample_t [WIN_ROWS-1:0]      right_col,
    output logic           [         3:0][3:0] window_eta,
    output logic           [         3:0]      need_here,
    output logic           [         3:0]      landing_need,
    output logic           [         3:0]      need_right
);

  localparam int unsigned SLOT_L = 0;
  localparam int unsigned SLOT_C = 1;
  localparam int unsigned SLOT_R = 2;

  // ---------------------------------------------------------------------------
  // Landing rows
  // ---------------------------------------------------------------------------

  logic           [WIN_ROWS-1:0][READ_BANK_W-1:0]      inflight_bank;
  hd_bpc_sample_t [WIN_COLS-1:0][   WIN_ROWS-1:0]      window;
  hd_bpc_sample_t [         2:0][   WIN_ROWS-1:0][3:0] landed;
  hd_bpc_sample_t [WIN_ROWS-1:0][            3:0]      landed_next;

  // A row read in the clock before, as the window holds it
  always_comb begin
    for (int x = 0; x < 3; x++) begin
      for (int r = 0; r < WIN_ROWS; r++) begin
        logic [ETA_W-1:0] flags;
        logic [      9:0] row;
        flags = eta_data[inflight_bank[r]];
        row   = {stripe, 2'b00} - 10'd1 + 10'(r);
        for (int j = 0; j < 4; j++) begin
          hd_bpc_sample_t sample;
          logic           in_block;
          in_block = !row[9] && (row < 10'(height)) &&
              (({load_group[x], 2'b00} + 10'(j)) < 10'(width));
          sample = sample_data[inflight_bank[r]][j];
          sample.valid = in_block;
          sample.sig_before = sample.sig_before && in_block;
          sample.bit_now = sample.bit_now && in_block;
          sample.refined = sample.refined && in_block;
          sample.eta = (flags[ETA_W-1-:ETA_TAG_W] == plane) && !(KIND == PASS_SIG && r != 0) &&
              flags[j] && in_block;
          landed[x][r][j] = sample;
        end
      end
    end
  end

  // first group of the next stripe
  always_comb begin
    for (int r = 0; r < WIN_ROWS; r++) begin
      logic [ETA_W-1:0] flags;
      logic [      9:0] row;
      logic             row_ok;
      logic             eta_ok;
      flags  = eta_data[inflight_bank[r]];
      row    = {stripe, 2'b00} + 10'd3 + 10'(r);
      row_ok = !row[9] && (row < 10'(height));
      eta_ok = (flags[ETA_W-1-:ETA_TAG_W] == plane) && !(KIND == PASS_SIG && r != 0);
      for (int j = 0; j < 4; j++) begin
        hd_bpc_sample_t sample;
        logic           in_block;
        sample            = sample_data[inflight_bank[r]][j];
        in_block          = row_ok && (10'(j) < 10'(width));
        sample.valid      = in_block;
        sample.sig_before = sample.sig_before && in_block;
        sample.bit_now    = sample.bit_now && in_block;
        sample.refined    = sample.refined && in_block;
        sample.eta        = eta_ok && flags[j] && in_block;
        landed_next[r][j] = sample;
      end
    end
  end


  // ---------------------------------------------------------------------------
  // Window register
  // ---------------------------------------------------------------------------

  // Only the last column of the left group is ever a neighbour, so the
  // window keeps that column and the centre and right groups: column 0 is
  // the left column, 1 to 4 the centre group and 5 to 8 the right group.
  localparam int unsigned COL_HERE = 1;
  localparam int unsigned COL_RIGHT = 5;

  // The moves are applied in this order, so a later one overrides an earlier
  // one on the same sample in the same clock.
  always_ff @(posedge clk) begin
    if (rst_n && !flush) begin
      for (int r = 0; r < WIN_ROWS; r++) begin
        if (load_inflight[SLOT_L][r]) begin
          window[0][r] <= landed[SLOT_L][r][3];
        end
        for (int j = 0; j < 4; j++) begin
          if (load_inflight[SLOT_C][r]) begin
            window[COL_HERE+j][r] <= landed[SLOT_C][r][j];
          end
          if (load_inflight[SLOT_R][r]) begin
            window[COL_RIGHT+j][r] <= landed[SLOT_R][r][j];
          end
        end
      end
      for (int r = 0; r < WIN_ROWS; r++) begin
        if (preload_inflight[r]) begin
          for (int j = 0; j < 4; j++) begin
            window[COL_RIGHT+j][r] <= landed_next[r][j];
          end
        end
      end
      for (int r = 0; r < WIN_ROWS; r++) begin
        if (rd_grant[r]) begin
          inflight_bank[r] <= rd_bank[r];
        end
      end

      // step on by one group
      if (step_now) begin
        window[0]   <= window[COL_HERE+3];
        window[4:1] <= window[8:5];
        window[8:5] <= '0;
      end

      // Visited flags of the coded column, numbered as in a window of three
      // whole groups. A flag of a left-group column other than the last is
      // never read again, so it is not kept.
      if (eta_write) begin
        for (int c = 0; c < WIN_COLS; c++) begin
          if (eta_column == 4'(c + 3)) begin
            for (int i = 0; i < 4; i++) begin
              window[c][i+1].eta <= column_eta[i];
            end
          end
        end
      end

      // a later group, from the right slot when it was read ahead
      if (enter_far) begin
        if (right_ahead) begin
          window[0]   <= '0;
          window[4:1] <= window[8:5];
          window[8:5] <= '0;
        end else begin
          window <= '0;
        end
      end

      // right slot rows landing as the window steps on
      if (window_shift) begin
        for (int r = 0; r < WIN_ROWS; r++) begin
          if (load_inflight[SLOT_R][r]) begin
            for (int j = 0; j < 4; j++) begin
              window[COL_HERE+j][r] <= landed[SLOT_R][r][j];
            end
          end
        end
      end

      // next stripe from the preloaded group
      if (preload_step) begin
        window[0]   <= '0;
        window[4:1] <= window[8:5];
        window[8:5] <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window outputs
  // ---------------------------------------------------------------------------

  // Each output picks from four columns by the two-bit column, so no index
  // arithmetic reaches the multiplexers.
  hd_bpc_sample_t [3:0][WIN_ROWS-1:0] left_set;
  hd_bpc_sample_t [3:0][WIN_ROWS-1:0] here_set;
  hd_bpc_sample_t [3:0][WIN_ROWS-1:0] right_set;

  always_comb begin
    left_set  = window[3:0];
    here_set  = window[4:1];
    right_set = window[5:2];
    for (int r = 0; r < WIN_ROWS; r++) begin
      left_col[r]  = left_set[column_pick][r];
      here_col[r]  = here_set[column_pick][r];
      right_col[r] = right_set[column_pick][r];
      if (last_group && column_pick == 2'd3) begin
        right_col[r] = '0;
      end
    end
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        window_eta[i][j] = window[COL_HERE+j][i+1].eta;
      end
    end
  end

  // a sample with something to code for this pass, which reads few of its fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic sample_needed(input hd_bpc_sample_t sample);
    case (KIND)
      PASS_SIG: return sample.valid && !sample.sig_before;
      PASS_REF: return sample.sig_before;
      default:  return sample.valid && !sample.sig_before && !sample.eta;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Columns are also checked in the rows of the centre and right slots as
  // they land, so a group entered by a load or a step loses no clock.
  always_comb begin
    need_here    = '0;
    landing_need = '0;
    need_right   = '0;
    for (int j = 0; j < 4; j++) begin
      for (int i = 1; i < 5; i++) begin
        need_here[j] |= sample_needed(window[COL_HERE+j][i]);
        landing_need[j] |= sample_needed(
            load_inflight[SLOT_C][i] ? landed[SLOT_C][i][j] : window[COL_HERE+j][i]
        );
        need_right[j] |= sample_needed(
            load_inflight[SLOT_R][i] ? landed[SLOT_R][i][j] : window[COL_RIGHT+j][i]
        );
      end
    end
  end

endmodule
