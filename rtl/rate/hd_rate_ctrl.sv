// =============================================================================
// hd_rate_ctrl.sv
// Layer sequencer: budgets, bisection, fill steps, commit
// =============================================================================

module hd_rate_ctrl
  import hd_pkg::*;
  import hd_t2_pkg::*;
  import hd_rate_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          flush,
    // tile
    input  logic                                          start,
    input  logic           [           4:0]               layers,
    input  logic           [LAYERS_MAX-1:0][        31:0] budget,
    input  logic           [LAYERS_MAX-1:0]               searched,
    input  logic           [LAYERS_MAX-1:0]               budgeted,
    input  logic                                          sop,
    input  logic                                          eph,
    input  logic                                          part_per_layer,
    output logic                                          busy,
    output logic                                          searching,
    output logic           [  THRESH_W-1:0]               search_lo,
    output logic           [  THRESH_W-1:0]               search_hi,
    output logic                                          impossible,
    output logic           [LAYERS_MAX-1:0][THRESH_W-1:0] threshold,
    output logic           [          31:0]               packet_total,
    // slot preparation
    output logic                                          prepare,
    input  logic                                          prepare_busy,
    // sweeps
    output logic                                          sweep_go,
    output hd_rate_sweep_e                                sweep,
    output logic                                          commit,
    output logic                                          keep,
    output logic           [           3:0]               layer,
    output logic           [  THRESH_W-1:0]               sweep_threshold,
    output logic           [     BLOCK_W:0]               fill_from,
    output logic           [     LEN_W-1:0]               cut_count,
    output logic           [           1:0]               role_hi,
    output logic           [           1:0]               role_lo,
    output logic           [           1:0]               role_trial,
    input  logic                                          sweep_done,
    input  logic           [          31:0]               sweep_bytes,
    input  logic           [          31:0]               sweep_unstuffed,
    input  logic           [          15:0]               sweep_packets,
    input  logic           [           4:0]               sweep_parts,
    input  logic                                          fill_found,
    input  logic           [     BLOCK_W:0]               fill_ordinal,
    input  logic           [   BLOCK_W-1:0]               fill_block,
    input  logic           [     LEN_W-1:0]               fill_start,
    input  logic           [     LEN_W-1:0]               fill_room,
    input  logic                                          fill_term,
    // code byte at the end of a cut
    output logic                                          byte_req,
    output logic           [   BLOCK_W-1:0]               byte_block,
    output logic           [     LEN_W-1:0]               byte_offset,
    input  logic                                          byte_valid,
    input  logic           [           7:0]               byte_value,
    // block moved by a fill step, while its record has room
    input  logic           [     BLOCK_W:0]               records_free,
    output logic                                          fill_mark,
    output logic           [   BLOCK_W-1:0]               fill_mark_block
);

  localparam logic [31:0] PART_MARKER_BYTES = 32'd14;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_LAYER,
    ST_PREPARE,
    ST_PREPARE_WAIT,
    ST_BASE,
    ST_EFFECTIVE,
    ST_BASE_CHECK,
    ST_SEARCH,
    ST_HULL,
    ST_WHOLE,
    ST_CUT_MID,
    ST_CUT_SEARCH,
    ST_CUT_BYTE,
    ST_CUT_WAIT,
    ST_CUT_TRY,
    ST_COMMIT,
    ST_FINISH
  } state_e;

  state_e                state;
  logic                  running;
  logic   [         4:0] iteration;
  logic   [THRESH_W-1:0] lo;
  logic   [THRESH_W-1:0] hi;
  logic   [THRESH_W-1:0] previous;
  logic   [        31:0] committed_bytes;
  logic   [        31:0] base_total;
  logic   [        31:0] effective;
  logic   [        31:0] empty_bytes;
  logic   [        31:0] empty_step;
  logic   [         4:0] scan_k;
  logic   [   LEN_W-1:0] count_lo;
  logic   [   LEN_W-1:0] count_hi;
  logic   [   LEN_W-1:0] count;
  logic                  byte_asked;
  logic   [   BLOCK_W:0] marks;
  logic                  marks_full;

  // A layer marks a block at most once a trial, so counting marks keeps the
  // records of the commit sweep within their memory.
  assign marks_full = marks >= records_free;
  logic [31:0] trial_total;
  logic [31:0] trial_unstuffed;
  logic        fits;
  logic        fits_unstuffed;

  assign busy = state != ST_IDLE;

  // step in hand, read by the bound checker's clock count
  /* verilator lint_off UNUSEDSIGNAL */
  hd_rate_step_e step;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    case (state)
      ST_LAYER, ST_PREPARE, ST_PREPARE_WAIT: step = STEP_PREPARE;
      ST_BASE, ST_EFFECTIVE, ST_BASE_CHECK: step = STEP_BASE;
      ST_SEARCH: step = STEP_SEARCH;
      ST_HULL: step = STEP_FILL1;
      ST_WHOLE, ST_CUT_MID, ST_CUT_SEARCH, ST_CUT_BYTE, ST_CUT_WAIT, ST_CUT_TRY: step = STEP_FILL2;
      ST_COMMIT: step = STEP_COMMIT;
      default: step = STEP_IDLE;
    endcase
  end
  assign searching = state == ST_SEARCH;
  assign search_lo = lo;
  assign search_hi = hi;

  // ---------------------------------------------------------------------------
  // Totals of a sweep
  // ---------------------------------------------------------------------------

  // A sweep reports the packet bytes of the layer in hand and the tile-parts
  // opened through it.
  assign trial_total = committed_bytes + sweep_bytes + PART_MARKER_BYTES * 32'(sweep_parts);
  assign trial_unstuffed = committed_bytes + sweep_unstuffed + PART_MARKER_BYTES * 32'(sweep_parts);
  assign fits = trial_total <= effective;
  assign fits_unstuffed = trial_unstuffed <= effective;
  assign sweep_threshold = (sweep == SWEEP_THRESHOLD) ? THRESH_W'(({1'b0, lo} + {1'b0, hi}) >> 1) :
                                                        hi;
  assign empty_step      = 32'(sweep_packets) * (32'd1 + (sop ? 32'd6 : 32'd0) +
                           (eph ? 32'd2 : 32'd0)) + (part_per_layer ? PART_MARKER_BYTES : '0);

  // ---------------------------------------------------------------------------
  // Slot roles
  // ---------------------------------------------------------------------------

  // The three slots of every block change roles together, so a decision
  // costs no write: a kept trial becomes the upper slot, a rejected
  // bisection trial the lower one.
  logic keep_trial;
  logic lower_trial;
  logic base_kept;

  // A fill trial changes one block, so a kept one rewrites that block's
  // upper slot instead of changing roles. The tally keeps the totals of
  // every kept sweep for the one-packet sweeps that follow.
  assign keep = keep_trial || fill_mark || base_kept;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      role_hi    <= 2'd0;
      role_lo    <= 2'd1;
      role_trial <= 2'd2;
    end else if (keep_trial) begin
      role_hi    <= role_trial;
      role_trial <= role_hi;
    end else if (lower_trial) begin
      role_lo    <= role_trial;
      role_trial <= role_lo;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  logic [BLOCK_W-1:0] cut_block;
  logic [  LEN_W-1:0] cut_start;
  logic               last_layer;

  assign last_layer = 5'(layer) + 1'b1 == layers;
  assign sweep_go    = (state inside {ST_BASE, ST_SEARCH, ST_HULL, ST_WHOLE, ST_CUT_SEARCH,
                                      ST_CUT_TRY, ST_COMMIT}) && !running && !sweep_done &&
                       !keep_trial && !lower_trial && !fill_mark;
  assign byte_req = state == ST_CUT_WAIT && !byte_asked;
  assign byte_block = cut_block;
  assign byte_offset = cut_start + count - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state           <= ST_IDLE;
      running         <= 1'b0;
      layer           <= '0;
      sweep           <= SWEEP_BASE;
      commit          <= 1'b0;
      fill_from       <= '0;
      cut_count       <= '0;
      cut_block       <= '0;
      cut_start       <= '0;
      byte_asked      <= 1'b0;
      iteration       <= '0;
      lo              <= '0;
      hi              <= THRESH_NONE;
      previous        <= THRESH_NONE;
      committed_bytes <= '0;
      base_total      <= '0;
      effective       <= '0;
      empty_bytes     <= '0;
      scan_k          <= '0;
      count_lo        <= '0;
      count_hi        <= '0;
      count           <= '0;
      impossible      <= 1'b0;
      threshold       <= '0;
      packet_total    <= '0;
      prepare         <= 1'b0;
      fill_mark       <= 1'b0;
      fill_mark_block <= '0;
      marks           <= '0;
      keep_trial      <= 1'b0;
      lower_trial     <= 1'b0;
      base_kept       <= 1'b0;
    end else begin
      prepare     <= 1'b0;
      fill_mark   <= 1'b0;
      keep_trial  <= 1'b0;
      lower_trial <= 1'b0;
      base_kept   <= 1'b0;
      if (fill_mark) begin
        marks <= marks + 1'b1;
      end
      if (sweep_go) begin
        running <= 1'b1;
      end
      if (sweep_done) begin
        running <= 1'b0;
      end

      case (state)
        ST_IDLE: begin
          if (start) begin
            layer           <= '0;
            previous        <= THRESH_NONE;
            committed_bytes <= '0;
            impossible      <= 1'b0;
            threshold       <= '0;
            packet_total    <= '0;
            state           <= ST_LAYER;
          end
        end

        ST_LAYER: begin
          if (5'(layer) == layers || layers == '0) begin
            state <= ST_FINISH;
          end else begin
            prepare <= 1'b1;
            marks   <= '0;
            state   <= ST_PREPARE;
          end
        end

        ST_PREPARE: begin
          state <= ST_PREPARE_WAIT;
        end

        ST_PREPARE_WAIT: begin
          if (!prepare_busy) begin
            commit <= 1'b0;
            sweep  <= SWEEP_BASE;
            if (searched[layer]) begin
              state <= ST_BASE;
            end else begin
              sweep  <= SWEEP_ALL;
              commit <= 1'b1;
              state  <= ST_COMMIT;
            end
          end
        end

        // -------------------------------------------------------------------
        // No new contribution, and the effective budget
        // -------------------------------------------------------------------

        ST_BASE: begin
          if (running && sweep_done) begin
            base_kept   <= 1'b1;
            base_total  <= trial_total;
            effective   <= budgeted[layer] ? budget[layer] : '1;
            empty_bytes <= '0;
            scan_k      <= 5'(layer) + 1'b1;
            state       <= ST_EFFECTIVE;
          end
        end

        // one later layer a clock, the empty bytes growing by a layer each
        ST_EFFECTIVE: begin
          if (scan_k >= 5'(LAYERS_MAX) || scan_k >= layers) begin
            state <= ST_BASE_CHECK;
          end else begin
            if (budgeted[scan_k[3:0]]) begin
              if (budget[scan_k[3:0]] < empty_bytes + empty_step) begin
                effective <= '0;
              end else if (budget[scan_k[3:0]] - (empty_bytes + empty_step) < effective) begin
                effective <= budget[scan_k[3:0]] - (empty_bytes + empty_step);
              end
            end
            empty_bytes <= empty_bytes + empty_step;
            scan_k      <= scan_k + 1'b1;
          end
        end

        ST_BASE_CHECK: begin
          lo        <= '0;
          hi        <= previous;
          iteration <= '0;
          if (base_total > effective) begin
            impossible       <= 1'b1;
            threshold[layer] <= previous;
            sweep            <= SWEEP_BASE;
            commit           <= 1'b1;
            state            <= ST_COMMIT;
          end else begin
            sweep <= SWEEP_THRESHOLD;
            state <= ST_SEARCH;
          end
        end

        // -------------------------------------------------------------------
        // Bisection
        // -------------------------------------------------------------------

        ST_SEARCH: begin
          if (running && sweep_done) begin
            if (fits) begin
              hi <= sweep_threshold;
              keep_trial <= 1'b1;
            end else begin
              lo <= sweep_threshold;
              lower_trial <= 1'b1;
            end
            iteration <= iteration + 1'b1;
            if (iteration == 5'(ITERATIONS - 1)) begin
              threshold[layer] <= fits ? sweep_threshold : hi;
              previous         <= fits ? sweep_threshold : hi;
              sweep            <= SWEEP_FILL_HULL;
              fill_from        <= '0;
              state            <= ST_HULL;
            end
          end
        end

        // -------------------------------------------------------------------
        // Fill step 1: next hull points in packet order
        // -------------------------------------------------------------------

        ST_HULL: begin
          if (running && sweep_done) begin
            if (!fill_found || marks_full) begin
              sweep     <= SWEEP_FILL_WHOLE;
              fill_from <= '0;
              state     <= ST_WHOLE;
            end else begin
              if (fits) begin
                fill_mark       <= 1'b1;
                fill_mark_block <= fill_block;
              end
              fill_from <= fill_ordinal + 1'b1;
            end
          end
        end

        // -------------------------------------------------------------------
        // Fill step 2: whole passes, then a cut
        // -------------------------------------------------------------------

        // A block takes whole passes while they fit, and the first that does
        // not is cut. A cut of a segment-ending pass is kept for the tile's
        // last layer.
        ST_WHOLE: begin
          if (running && sweep_done) begin
            if (!fill_found || marks_full) begin
              sweep  <= SWEEP_BASE;
              commit <= 1'b1;
              state  <= ST_COMMIT;
            end else if (fits) begin
              fill_mark       <= 1'b1;
              fill_mark_block <= fill_block;
              fill_from       <= fill_ordinal;
            end else if ((fill_term && !last_layer) || fill_room <= LEN_W'(1)) begin
              fill_from <= fill_ordinal + 1'b1;
            end else begin
              fill_from <= fill_ordinal;
              cut_block <= fill_block;
              cut_start <= fill_start;
              sweep     <= SWEEP_FILL_CUT;
              if (fits_unstuffed) begin
                count <= fill_room - 1'b1;
                state <= ST_CUT_BYTE;
              end else begin
                count_lo <= '0;
                count_hi <= fill_room - 1'b1;
                state    <= ST_CUT_MID;
              end
            end
          end
        end

        // The unstuffed total grows with every byte, so the count is bisected
        // on it, and then steps down until the exact total fits and the last
        // byte is not 0xFF.
        ST_CUT_MID: begin
          if (count_lo >= count_hi) begin
            count <= count_lo;
            state <= ST_CUT_BYTE;
          end else begin
            cut_count <= LEN_W'((25'(count_lo) + 25'(count_hi) + 25'd1) >> 1);
            state     <= ST_CUT_SEARCH;
          end
        end

        ST_CUT_SEARCH: begin
          if (running && sweep_done) begin
            if (fits_unstuffed) begin
              count_lo <= cut_count;
            end else begin
              count_hi <= cut_count - 1'b1;
            end
            state <= ST_CUT_MID;
          end
        end

        ST_CUT_BYTE: begin
          byte_asked <= 1'b0;
          if (count == '0) begin
            sweep     <= SWEEP_FILL_WHOLE;
            fill_from <= fill_from + 1'b1;
            state     <= ST_WHOLE;
          end else begin
            state <= ST_CUT_WAIT;
          end
        end

        // code byte at the end of the count
        ST_CUT_WAIT: begin
          if (byte_req) begin
            byte_asked <= 1'b1;
          end
          if (byte_valid) begin
            if (byte_value == 8'hFF) begin
              count <= count - 1'b1;
              state <= ST_CUT_BYTE;
            end else begin
              cut_count <= count;
              state     <= ST_CUT_TRY;
            end
          end
        end

        ST_CUT_TRY: begin
          if (running && sweep_done) begin
            if (fits) begin
              fill_mark       <= 1'b1;
              fill_mark_block <= cut_block;
              sweep           <= SWEEP_FILL_WHOLE;
              fill_from       <= fill_from + 1'b1;
              state           <= ST_WHOLE;
            end else begin
              count <= count - 1'b1;
              state <= ST_CUT_BYTE;
            end
          end
        end

        // -------------------------------------------------------------------
        // Commit sweep
        // -------------------------------------------------------------------

        ST_COMMIT: begin
          if (running && sweep_done) begin
            committed_bytes <= committed_bytes + sweep_bytes;
            packet_total    <= packet_total + sweep_bytes;
            commit          <= 1'b0;
            layer           <= layer + 1'b1;
            state           <= ST_LAYER;
          end
        end

        ST_FINISH: begin
          state <= ST_IDLE;
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

endmodule
