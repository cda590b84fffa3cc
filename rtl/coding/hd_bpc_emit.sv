// =============================================================================
// hd_bpc_emit.sv
// Symbol emission and distortion sum of one pass
// =============================================================================

module hd_bpc_emit
  import hd_pkg::*;
  import hd_bpc_pkg::*;
#(
    parameter hd_pass_e KIND = PASS_SIG
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // coded column
    input  logic                          column_go,
    input  hd_bpc_slot_t [SLOTS-1:0]      column_slots,
    input  logic         [      3:0]      column_adds,
    input  logic         [      3:0][5:0] column_index,
    output logic                          column_busy,
    output logic                          column_last,

    // pass end
    input  logic       tail,
    input  logic [2:0] tail_step,
    input  logic       term_pass,
    input  logic       reset_pass,
    input  logic       raw_after,
    output logic       tail_fire,

    // symbols
    output logic    push_valid,
    input  logic    push_ready,
    output hd_sym_t push_sym,

    // distortion
    input  logic                     sum_clear,
    output logic signed [DIST_W-1:0] pass_sum
);

  // ---------------------------------------------------------------------------
  // Pending symbols of the last column
  // ---------------------------------------------------------------------------

  hd_bpc_slot_t [SLOTS-1:0] pending;
  logic         [SLOTS-1:0] pending_valid;
  logic         [SLOTS-1:0] pending_first;
  logic                     push_tail;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      pending_valid[i] = pending[i].valid;
    end
    pending_first = pending_valid & (~pending_valid + 1'b1);
  end

  assign column_busy = pending_valid != '0;
  assign column_last = (pending_valid & ~pending_first) == '0;
  assign push_tail   = tail && !column_busy;
  assign push_valid  = column_busy || push_tail;
  assign tail_fire   = push_tail && push_ready;

  always_comb begin
    push_sym = '0;
    if (column_busy) begin
      for (int i = 0; i < SLOTS; i++) begin
        if (pending_first[i]) begin
          push_sym.op = pending[i].raw ? SYM_RAW : SYM_CX;
          push_sym.cx = pending[i].raw ? '0 : pending[i].cx;
          push_sym.d  = pending[i].d;
        end
      end
    end else if (tail_step < 3'd4) begin
      push_sym.op = SYM_CX;
      push_sym.cx = CX_UNIFORM;
      push_sym.d  = !tail_step[0];
    end else begin
      push_sym.op       = SYM_PASS_END;
      push_sym.term     = term_pass;
      push_sym.reset    = reset_pass;
      push_sym.raw_next = raw_after;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int i = 0; i < SLOTS; i++) begin
        pending[i].valid <= 1'b0;
      end
    end else if (column_go) begin
      pending <= column_slots;
    end else if (column_busy && push_ready) begin
      for (int i = 0; i < SLOTS; i++) begin
        if (pending_first[i]) begin
          pending[i].valid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Distortion sum
  // ---------------------------------------------------------------------------

  // Table look-up one clock after the column, to keep it off the context path.
  // TS grows by one step an index, and TR by one step an index away from its
  // middle, so a column adds its folded indices once and scales the sum.
  // Four table values of at most 16 bits each fit the column sum.
  localparam int unsigned COLUMN_SUM_W = 18;
  localparam int unsigned INDEX_SUM_W = 7;
  localparam int signed TS_BASE = int'(hd_dist_tables_pkg::TS[0]);
  localparam int signed TS_STEP = int'(hd_dist_tables_pkg::TS[1]) - TS_BASE;
  localparam int unsigned MIDDLE = hd_dist_tables_pkg::DIST_INDEX / 2;
  localparam int signed TR_BASE = int'(hd_dist_tables_pkg::TR[MIDDLE]);
  localparam int signed TR_STEP = int'(hd_dist_tables_pkg::TR[MIDDLE+1]) - TR_BASE;

  logic        [             3:0]      adds_q;
  logic        [             3:0][5:0] index_q;
  logic        [             2:0]      add_count;
  logic        [ INDEX_SUM_W-1:0]      index_sum;
  logic signed [COLUMN_SUM_W-1:0]      column_sum;

  always_comb begin
    add_count = '0;
    index_sum = '0;
    for (int i = 0; i < 4; i++) begin
      logic [3:0] distance;
      distance = index_q[i][5] ? index_q[i][4:1] : ~index_q[i][4:1];
      if (adds_q[i]) begin
        add_count = add_count + 1'b1;
        if (KIND == PASS_REF) begin
          index_sum = index_sum + INDEX_SUM_W'(distance);
        end else begin
          index_sum = index_sum + INDEX_SUM_W'(index_q[i][4:0]);
        end
      end
    end
    if (KIND == PASS_REF) begin
      column_sum = COLUMN_SUM_W'(TR_BASE) * COLUMN_SUM_W'(add_count) +
          COLUMN_SUM_W'(TR_STEP) * COLUMN_SUM_W'(index_sum);
    end else begin
      column_sum = COLUMN_SUM_W'(TS_BASE) * COLUMN_SUM_W'(add_count) +
          COLUMN_SUM_W'(TS_STEP) * COLUMN_SUM_W'(index_sum);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      adds_q   <= '0;
      pass_sum <= '0;
    end else begin
      adds_q   <= column_go ? column_adds : '0;
      pass_sum <= sum_clear ? '0 : pass_sum + DIST_W'(column_sum);
    end
  end

  always_ff @(posedge clk) begin
    index_q <= column_index;
  end

endmodule
