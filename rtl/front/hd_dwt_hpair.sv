// =============================================================================
// hd_dwt_hpair.sv
// One horizontal lifting pair on a streaming row
// =============================================================================

module hd_dwt_hpair
  import hd_pkg::*;
  import hd_dwt_pkg::*;
#(
    parameter int unsigned PAIR = 0
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     flush,
    input  logic                     advance,
    input  hd_dwt_beat_t             in_beat,
    input  logic         [DWT_W-1:0] in_even,
    input  logic                     in_even_valid,
    input  logic         [DWT_W-1:0] in_odd,
    input  logic                     in_odd_valid,
    output hd_dwt_beat_t             out_beat,
    output logic         [DWT_W-1:0] out_low,
    output logic                     out_low_valid,
    output logic         [DWT_W-1:0] out_high,
    output logic                     out_high_valid,
    output logic                     busy
);

  typedef logic signed [DWT_W-1:0] word_t;
  typedef logic signed [LIFT_SUM_W-1:0] wide_t;
  typedef logic [LIFT_ACC_W-1:0] acc_t;

  localparam logic signed [LIFT_CONST_W-1:0] PREDICT = (PAIR == 0) ? LIFT_ALPHA : LIFT_GAMMA;
  localparam logic signed [LIFT_CONST_W-1:0] UPDATE = (PAIR == 0) ? LIFT_BETA : LIFT_DELTA;
  // ---------------------------------------------------------------------------
  // Stage 1: predict operands from the previous pair of the row
  // ---------------------------------------------------------------------------

  hd_dwt_beat_t q1_beat;
  word_t        q1_even;
  logic         q1_even_valid;
  word_t        q1_odd;
  logic         q1_odd_valid;
  word_t        h_even;
  word_t        h_odd;
  logic         h_has_even;
  logic         h_has_odd;
  logic         q1_act;
  logic         q1_prev_even;
  logic         q1_prev_odd;
  wide_t        q1_sum;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      q1_beat.valid <= 1'b0;
    end else if (advance) begin
      q1_beat <= in_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      q1_even       <= in_even;
      q1_even_valid <= in_even_valid;
      q1_odd        <= in_odd;
      q1_odd_valid  <= in_odd_valid;
    end
  end

  assign q1_act = q1_beat.valid && q1_beat.vout;
  assign q1_prev_even = !q1_beat.first && h_has_even;
  assign q1_prev_odd = !q1_beat.first && h_has_odd;

  always_comb begin
    word_t left;
    word_t right;
    left   = q1_prev_even ? h_even : q1_even;
    right  = q1_even_valid ? q1_even : h_even;
    q1_sum = wide_t'(left) + wide_t'(right);
  end

  always_ff @(posedge clk) begin
    if (advance && q1_act) begin
      h_even     <= q1_even;
      h_odd      <= q1_odd;
      h_has_even <= q1_even_valid;
      h_has_odd  <= q1_odd_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: predict product, with the odd sample and the rounding half
  // ---------------------------------------------------------------------------

  // Each stage holds the previous even and odd samples (e, o) of its beat
  // and the current even and odd inputs for the pass-through case.
  typedef struct packed {
    logic  pass;
    logic  lone;
    word_t prev_even;
    logic  prev_even_valid;
    word_t prev_odd;
    logic  prev_odd_valid;
    word_t even;
    logic  even_valid;
    word_t odd;
    logic  odd_valid;
  } carry_t;

  hd_dwt_beat_t q2_beat;
  carry_t       q2_carry;
  wide_t        q2_sum;
  acc_t         q2_acc;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      q2_beat.valid <= 1'b0;
    end else if (advance) begin
      q2_beat <= q1_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      q2_carry.pass            <= q1_beat.bypass || (PAIR != 0 && !q1_beat.irreversible);
      q2_carry.lone            <= !q1_prev_even && !q1_even_valid;
      q2_carry.prev_even       <= h_even;
      q2_carry.prev_even_valid <= q1_prev_even;
      q2_carry.prev_odd        <= h_odd;
      q2_carry.prev_odd_valid  <= q1_prev_odd;
      q2_carry.even            <= q1_even;
      q2_carry.even_valid      <= q1_even_valid;
      q2_carry.odd             <= q1_odd;
      q2_carry.odd_valid       <= q1_odd_valid;
      q2_sum                   <= q1_sum;
    end
  end

  hd_dwt_cmul #(
      .IN_W    (LIFT_SUM_W),
      .OUT_W   (LIFT_ACC_W),
      .CONSTANT(longint'(PREDICT))
  ) u_predict (
      .x     (q2_sum),
      .addend(lift_addend(q2_carry.prev_odd)),
      .y     (q2_acc)
  );

  // ---------------------------------------------------------------------------
  // Stage 3: high-pass value and update operands
  // ---------------------------------------------------------------------------

  hd_dwt_beat_t q3_beat;
  carry_t       q3_carry;
  wide_t        q3_sum;
  acc_t         q3_acc;
  logic         q3_act;
  word_t        q3_e;
  logic         q3_e_valid;
  word_t        q3_d;
  logic         q3_d_valid;
  word_t        h_detail;
  logic         h_has_detail;
  logic         q3_has_neighbour;
  wide_t        q3_update_sum;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      q3_beat.valid <= 1'b0;
    end else if (advance) begin
      q3_beat <= q2_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      q3_carry   <= q2_carry;
      q3_sum     <= q2_sum;
      q3_acc     <= q2_acc;
    end
  end

  assign q3_act = q3_beat.valid && q3_beat.vout;

  always_comb begin
    word_t left;
    word_t right;
    if (q3_carry.pass) begin
      q3_e       = q3_carry.even;
      q3_e_valid = q3_carry.even_valid;
      q3_d       = q3_carry.odd;
      q3_d_valid = q3_carry.odd_valid;
    end else begin
      q3_e       = q3_carry.prev_even;
      q3_e_valid = q3_carry.prev_even_valid;
      q3_d_valid = q3_carry.prev_odd_valid;
      if (q3_carry.lone) begin
        // A lone odd sample doubles under 5/3 and stays under 9/7
        q3_d = q3_beat.irreversible ? q3_carry.prev_odd : (q3_carry.prev_odd <<< 1);
      end else if (q3_beat.irreversible) begin
        q3_d = word_t'(lift_word(q3_acc));
      end else begin
        q3_d = q3_carry.prev_odd - word_t'(q3_sum >>> 1);
      end
    end
    left = h_has_detail ? h_detail : q3_d;
    right = q3_d_valid ? q3_d : h_detail;
    q3_update_sum = wide_t'(left) + wide_t'(right);
    q3_has_neighbour = h_has_detail || q3_d_valid;
  end

  // The first beat of a row carries no detail, so the state clears itself.
  always_ff @(posedge clk) begin
    if (advance && q3_act) begin
      h_detail     <= q3_d;
      h_has_detail <= q3_d_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: update product, with the even sample and the rounding half
  // ---------------------------------------------------------------------------

  hd_dwt_beat_t q4_beat;
  logic         q4_pass;
  word_t        q4_e;
  logic         q4_e_valid;
  word_t        q4_d;
  logic         q4_d_valid;
  logic         q4_has_neighbour;
  wide_t        q4_sum;
  acc_t         q4_acc;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      q4_beat.valid <= 1'b0;
    end else if (advance) begin
      q4_beat <= q3_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      q4_pass          <= q3_carry.pass;
      q4_e             <= q3_e;
      q4_e_valid       <= q3_e_valid;
      q4_d             <= q3_d;
      q4_d_valid       <= q3_d_valid;
      q4_has_neighbour <= q3_has_neighbour;
      q4_sum           <= q3_update_sum;
    end
  end

  hd_dwt_cmul #(
      .IN_W    (LIFT_SUM_W),
      .OUT_W   (LIFT_ACC_W),
      .CONSTANT(longint'(UPDATE))
  ) u_update (
      .x     (q4_sum),
      .addend(lift_addend(q4_e)),
      .y     (q4_acc)
  );

  // ---------------------------------------------------------------------------
  // Stage 5: low-pass value
  // ---------------------------------------------------------------------------

  hd_dwt_beat_t q5_beat;
  logic         q5_pass;
  word_t        q5_e;
  logic         q5_e_valid;
  word_t        q5_d;
  logic         q5_d_valid;
  logic         q5_has_neighbour;
  wide_t        q5_sum;
  acc_t         q5_acc;
  logic         q5_act;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      q5_beat.valid <= 1'b0;
    end else if (advance) begin
      q5_beat <= q4_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      q5_pass          <= q4_pass;
      q5_e             <= q4_e;
      q5_e_valid       <= q4_e_valid;
      q5_d             <= q4_d;
      q5_d_valid       <= q4_d_valid;
      q5_has_neighbour <= q4_has_neighbour;
      q5_sum           <= q4_sum;
      q5_acc           <= q4_acc;
    end
  end

  assign q5_act = q5_beat.valid && q5_beat.vout;

  always_comb begin
    if (q5_pass || !q5_has_neighbour) begin
      out_low = q5_e;
    end else if (q5_beat.irreversible) begin
      out_low = word_t'(lift_word(q5_acc));
    end else begin
      out_low = q5_e + word_t'((q5_sum + wide_t'(2)) >>> 2);
    end
  end

  assign out_beat = q5_beat;
  assign out_low_valid = q5_act && q5_e_valid;
  assign out_high = q5_d;
  assign out_high_valid = q5_act && q5_d_valid;
  assign busy = q1_beat.valid || q2_beat.valid || q3_beat.valid || q4_beat.valid || q5_beat.valid;

endmodule
