// =============================================================================
// hd_dwt_vpair.sv
// One vertical lifting pair with its line state
// =============================================================================

module hd_dwt_vpair
  import hd_pkg::*;
  import hd_dwt_pkg::*;
#(
    parameter int unsigned PAIR = 0
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          flush,
    input  logic                          advance,
    input  hd_dwt_beat_t                  in_beat,
    input  logic         [1:0][DWT_W-1:0] in_x,
    input  logic         [1:0][DWT_W-1:0] late_x,
    output hd_dwt_beat_t                  out_beat,
    output logic         [1:0][DWT_W-1:0] out_r,
    output hd_dwt_beat_t [2:0]            hazard_beats,
    output logic                          busy
);

  typedef logic signed [DWT_W-1:0] word_t;
  typedef logic signed [LIFT_SUM_W-1:0] wide_t;
  typedef logic [LIFT_ACC_W-1:0] acc_t;

  localparam logic signed [LIFT_CONST_W-1:0] PREDICT = (PAIR == 0) ? LIFT_ALPHA : LIFT_GAMMA;
  localparam logic signed [LIFT_CONST_W-1:0] UPDATE = (PAIR == 0) ? LIFT_BETA : LIFT_DELTA;

  // ---------------------------------------------------------------------------
  // Line state
  // ---------------------------------------------------------------------------

  logic [ PAIR_W-1:0] even_rd;
  logic [ PAIR_W-1:0] odd_rd;
  logic [ PAIR_W-1:0] detail_rd;
  logic               even_wr;
  logic               odd_wr;
  logic               detail_wr;
  logic [ PAIR_W-1:0] even_data;
  logic [ PAIR_W-1:0] odd_data;
  logic [ PAIR_W-1:0] detail_data;
  logic               rd_en;
  logic [LINE_AW-1:0] line_wr_addr;

  assign rd_en = advance && in_beat.valid && !in_beat.tail && !in_beat.bypass;

  hd_ram_2p #(
      .WIDTH(PAIR_W),
      .DEPTH(LINE_DEPTH)
  ) u_line_even (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(in_beat.line_addr),
      .rd_data(even_rd),
      .wr_en  (even_wr),
      .wr_addr(line_wr_addr),
      .wr_data(even_data),
      .wr_mask('1)
  );

  hd_ram_2p #(
      .WIDTH(PAIR_W),
      .DEPTH(LINE_DEPTH)
  ) u_line_odd (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(in_beat.line_addr),
      .rd_data(odd_rd),
      .wr_en  (odd_wr),
      .wr_addr(line_wr_addr),
      .wr_data(odd_data),
      .wr_mask('1)
  );

  hd_ram_2p #(
      .WIDTH(PAIR_W),
      .DEPTH(LINE_DEPTH)
  ) u_line_detail (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(in_beat.line_addr),
      .rd_data(detail_rd),
      .wr_en  (detail_wr),
      .wr_addr(line_wr_addr),
      .wr_data(detail_data),
      .wr_mask('1)
  );

  // ---------------------------------------------------------------------------
  // Stage 1: predict operands
  // ---------------------------------------------------------------------------

  hd_dwt_beat_t       p1_beat;
  hd_vop_e            p1_vop;
  word_t        [1:0] p1_in;
  word_t        [1:0] p1_x;
  word_t        [1:0] p1_even;
  word_t        [1:0] p1_odd;
  word_t        [1:0] p1_detail;
  wide_t        [1:0] p1_sum;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      p1_beat.valid <= 1'b0;
    end else if (advance) begin
      p1_beat <= in_beat;
      p1_in   <= in_x;
    end
  end

  hd_vstep_t p1_step;
  assign p1_step = (PAIR == 0) ? p1_beat.step_a : p1_beat.step_b;
  assign p1_vop  = p1_step.vop;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      word_t left;
      word_t right;
      p1_x[c] = (PAIR == 0 && p1_beat.from_row) ? word_t'(late_x[c]) : p1_in[c];
      p1_even[c] = word_t'(even_rd[c*DWT_W+:DWT_W]);
      p1_odd[c] = word_t'(odd_rd[c*DWT_W+:DWT_W]);
      p1_detail[c] = word_t'(detail_rd[c*DWT_W+:DWT_W]);
      if (p1_vop == VOP_EVEN) begin
        left  = p1_step.mirror_e ? p1_x[c] : p1_even[c];
        right = p1_x[c];
      end else begin
        left  = p1_even[c];
        right = p1_even[c];
      end
      p1_sum[c] = wide_t'(left) + wide_t'(right);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: predict product, with the odd sample and the rounding half
  // ---------------------------------------------------------------------------

  hd_dwt_beat_t       p2_beat;
  word_t        [1:0] p2_x;
  word_t        [1:0] p2_even;
  word_t        [1:0] p2_odd;
  word_t        [1:0] p2_detail;
  wide_t        [1:0] p2_sum;
  acc_t         [1:0] p2_acc;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      p2_beat.valid <= 1'b0;
    end else if (advance) begin
      p2_beat <= p1_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      p2_x      <= p1_x;
      p2_even   <= p1_even;
      p2_odd    <= p1_odd;
      p2_detail <= p1_detail;
      p2_sum    <= p1_sum;
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_predict
    hd_dwt_cmul #(
        .IN_W    (LIFT_SUM_W),
        .OUT_W   (LIFT_ACC_W),
        .CONSTANT(longint'(PREDICT))
    ) u_predict (
        .x     (p2_sum[c]),
        .addend(lift_addend(p2_odd[c])),
        .y     (p2_acc[c])
    );
  end

  // ---------------------------------------------------------------------------
  // Stage 3: high-pass value, line state write and update operands
  // ---------------------------------------------------------------------------

  hd_dwt_beat_t       p3_beat;
  hd_vstep_t          p3_step;
  word_t        [1:0] p3_x;
  word_t        [1:0] p3_even;
  word_t        [1:0] p3_odd;
  word_t        [1:0] p3_detail;
  wide_t        [1:0] p3_sum;
  acc_t         [1:0] p3_acc;
  word_t        [1:0] p3_dn;
  wide_t        [1:0] p3_update_sum;
  logic               p3_data;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      p3_beat.valid <= 1'b0;
    end else if (advance) begin
      p3_beat <= p2_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      p3_x       <= p2_x;
      p3_even    <= p2_even;
      p3_odd     <= p2_odd;
      p3_detail  <= p2_detail;
      p3_sum     <= p2_sum;
      p3_acc     <= p2_acc;
    end
  end

  assign p3_step = (PAIR == 0) ? p3_beat.step_a : p3_beat.step_b;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      word_t left;
      word_t right;
      if (p3_beat.irreversible) begin
        p3_dn[c] = word_t'(lift_word(p3_acc[c]));
      end else begin
        p3_dn[c] = p3_odd[c] - word_t'(p3_sum[c] >>> 1);
      end
      if (p3_step.vop == VOP_F2EVEN) begin
        left  = p3_detail[c];
        right = p3_detail[c];
      end else begin
        left  = p3_step.mirror_d ? p3_dn[c] : p3_detail[c];
        right = p3_dn[c];
      end
      p3_update_sum[c] = wide_t'(left) + wide_t'(right);
    end
  end

  assign p3_data = p3_beat.valid && !p3_beat.tail && advance;
  assign even_wr = p3_data && (p3_step.vop == VOP_EVEN);
  assign detail_wr = p3_data && (p3_step.vop == VOP_EVEN) && p3_step.write_d;
  assign odd_wr = p3_data && (p3_step.vop == VOP_ODD);
  assign line_wr_addr = p3_beat.line_addr;
  assign even_data = p3_x;
  assign odd_data = p3_x;
  assign detail_data = p3_dn;

  // ---------------------------------------------------------------------------
  // Stage 4: update product, with the even sample and the rounding half
  // ---------------------------------------------------------------------------

  hd_dwt_beat_t       p4_beat;
  word_t        [1:0] p4_x;
  word_t        [1:0] p4_even;
  word_t        [1:0] p4_odd;
  word_t        [1:0] p4_detail;
  word_t        [1:0] p4_dn;
  wide_t        [1:0] p4_sum;
  acc_t         [1:0] p4_acc;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      p4_beat.valid <= 1'b0;
    end else if (advance) begin
      p4_beat <= p3_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      p4_x      <= p3_x;
      p4_even   <= p3_even;
      p4_odd    <= p3_odd;
      p4_detail <= p3_detail;
      p4_dn     <= p3_dn;
      p4_sum    <= p3_update_sum;
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_update
    hd_dwt_cmul #(
        .IN_W    (LIFT_SUM_W),
        .OUT_W   (LIFT_ACC_W),
        .CONSTANT(longint'(UPDATE))
    ) u_update (
        .x     (p4_sum[c]),
        .addend(lift_addend(p4_even[c])),
        .y     (p4_acc[c])
    );
  end

  // ---------------------------------------------------------------------------
  // Stage 5: low-pass value and row select
  // ---------------------------------------------------------------------------

  hd_dwt_beat_t       p5_beat;
  hd_vstep_t          p5_step;
  word_t        [1:0] p5_x;
  word_t        [1:0] p5_even;
  word_t        [1:0] p5_odd;
  word_t        [1:0] p5_detail;
  word_t        [1:0] p5_dn;
  wide_t        [1:0] p5_sum;
  acc_t         [1:0] p5_acc;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      p5_beat.valid <= 1'b0;
    end else if (advance) begin
      p5_beat <= p4_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      p5_x       <= p4_x;
      p5_even    <= p4_even;
      p5_odd     <= p4_odd;
      p5_detail  <= p4_detail;
      p5_dn      <= p4_dn;
      p5_sum     <= p4_sum;
      p5_acc     <= p4_acc;
    end
  end

  assign p5_step = (PAIR == 0) ? p5_beat.step_a : p5_beat.step_b;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      word_t smooth;
      if (p5_beat.irreversible) begin
        smooth = word_t'(lift_word(p5_acc[c]));
      end else begin
        smooth = p5_even[c] + word_t'((p5_sum[c] + wide_t'(2)) >>> 2);
      end
      case (p5_step.vop)
        VOP_EVEN:   out_r[c] = smooth;
        VOP_ODD:    out_r[c] = p5_detail[c];
        VOP_F1EVEN: out_r[c] = p5_detail[c];
        VOP_F1ODD:  out_r[c] = smooth;
        VOP_F2EVEN: out_r[c] = p5_step.single ? p5_even[c] : smooth;
        VOP_F2ODD: begin
          // A lone odd sample doubles under 5/3 and stays under 9/7
          if (!p5_step.single) begin
            out_r[c] = p5_dn[c];
          end else if (p5_beat.irreversible) begin
            out_r[c] = p5_odd[c];
          end else begin
            out_r[c] = p5_odd[c] <<< 1;
          end
        end
        default:    out_r[c] = p5_x[c];
      endcase
    end
  end

  assign out_beat = p5_beat;
  assign hazard_beats = {p3_beat, p2_beat, p1_beat};
  logic unused_step;
  assign unused_step = ^{p1_step, p3_step, p5_step};

  assign busy = p1_beat.valid || p2_beat.valid || p3_beat.valid || p4_beat.valid || p5_beat.valid;

endmodule
