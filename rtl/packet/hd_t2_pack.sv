// =============================================================================
// hd_t2_pack.sv
// Header bit packer with stuffing after 0xFF
// =============================================================================

module hd_t2_pack
  import hd_pkg::*;
  import hd_t2_pkg::*;
#(
    parameter  bit          DRY        = 1'b0,
    parameter  int unsigned BEAT_W     = 296,
    localparam int unsigned BEAT_LEN_W = $clog2(BEAT_W + 1)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            flush,
    output logic                            advance,
    input  logic                            in_valid,
    input  hd_coder_beat_t                  in_beat,
    input  logic           [    BEAT_W-1:0] in_bits,
    input  logic           [BEAT_LEN_W-1:0] in_len,
    output logic                            out_valid,
    input  logic                            out_ready,
    output logic           [AXI_DATA_W-1:0] out_data,
    output logic           [           4:0] out_count,
    output logic                            done,
    output logic           [          15:0] done_packet,
    output logic           [          31:0] done_bytes,
    output logic           [          31:0] done_plain,
    output logic                            busy
);

  localparam int unsigned JOIN_W = PACK_W + 16;
  localparam int unsigned BYTES_STEP = 8;
  localparam int unsigned TAKE_W = $clog2(PACK_W + 1);

  // ---------------------------------------------------------------------------
  // Beat intake
  // ---------------------------------------------------------------------------

  // The beat is left-aligned once, then taken PACK_W bits a clock.
  logic                            p_valid;
  // only the operation and the packet fields are read here
  /* verilator lint_off UNUSEDSIGNAL */
  hd_coder_beat_t                  p_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [    BEAT_W-1:0] p_bits;
  logic           [BEAT_LEN_W-1:0] p_left;
  logic                            p_more;
  logic                            p_take;
  logic           [    TAKE_W-1:0] take;
  logic           [    PACK_W-1:0] chunk;
  logic           [BEAT_LEN_W-1:0] next_left;

  // The bits taken in a clock and the flag of a longer beat are registered
  // with p_left, because they head the byte chain below.
  assign next_left = p_left - BEAT_LEN_W'(PACK_W);
  assign chunk     = p_bits[BEAT_W-1-:PACK_W];

  logic [           7:0]      acc;
  logic [           3:0]      acc_bits;
  logic                       after_ff;
  logic [          31:0]      packet_bytes;
  logic [          15:0]      packet_next;
  logic [          15:0]      packet_open;
  logic [           4:0]      step_sent;
  logic [           4:0]      close_count;
  logic [          31:0]      packet_bits;
  logic [          31:0]      plain_bits;

  logic [    JOIN_W-1:0]      joined;
  logic [           7:0]      joined_bits;
  logic [BYTES_STEP-1:0][7:0] step_bytes;
  logic [           4:0]      step_count;
  logic [           7:0]      rest;
  logic [           3:0]      rest_bits;
  logic                       rest_ff;

  // Byte i starts at 8i - s, where s counts the seven-bit bytes before it. A
  // byte after 0xFF takes seven bits behind a zero and is never 0xFF itself,
  // so s stays below SHIFTS. The chain carries s one-hot and picks from
  // windows formed in parallel, to keep it short.
  localparam int unsigned SHIFTS = BYTES_STEP / 2 + 1;

  logic [JOIN_W-1:0][7:0] window;
  logic [SHIFTS-1:0]      shift_hot;
  logic                   stuffed;
  logic [       7:0]      cut;
  logic                   whole;
  logic [       7:0]      position;

  always_comb begin
    joined = (JOIN_W'(acc) << (JOIN_W - int'(acc_bits))) |
             (JOIN_W'(chunk) << (JOIN_W - PACK_W - int'(acc_bits)));
    joined_bits = 8'(acc_bits) + (p_take ? 8'(take) : 8'd0);
    window = '0;
    for (int b = 0; b + 8 <= int'(JOIN_W); b++) begin
      window[b] = joined[JOIN_W-1-b-:8];
    end

    shift_hot  = SHIFTS'(1);
    stuffed    = after_ff;
    step_bytes = '0;
    step_count = '0;
    position   = '0;
    rest_ff    = after_ff;
    for (int i = 0; i < int'(BYTES_STEP); i++) begin
      cut   = '0;
      whole = 1'b0;
      for (int k = 0; k < int'(SHIFTS); k++) begin
        if (shift_hot[k] && 8 * i >= k) begin
          cut   = cut | (stuffed ? {1'b0, window[8*i-k][7:1]} : window[8*i-k]);
          whole = whole | (8 * i - k + (stuffed ? 7 : 8) <= int'(joined_bits));
        end
      end
      if (whole) begin
        step_bytes[i] = cut;
        step_count    = step_count + 1'b1;
        position      = position + (stuffed ? 8'd7 : 8'd8);
        rest_ff       = cut == 8'hff;
      end
      if (stuffed) begin
        shift_hot = shift_hot << 1;
      end
      stuffed = whole && (cut == 8'hff);
    end
    rest_bits = 4'(joined_bits - position);
    rest      = 8'(window[position] >> (8 - int'(rest_bits)));
  end

  // ---------------------------------------------------------------------------
  // Packer sequence
  // ---------------------------------------------------------------------------

  logic                  o_valid;
  logic [AXI_DATA_W-1:0] o_data;
  logic [           4:0] o_count;
  logic                  o_stall;
  logic [AXI_DATA_W-1:0] emit_data;
  logic [           4:0] emit_count;
  logic [           7:0] pad_byte;
  logic                  pad;

  assign o_stall     = !DRY && o_valid && !out_ready;
  assign advance     = !o_stall && !p_more;
  assign p_take      = p_valid && (p_beat.op != COP_CLOSE);
  assign pad         = (acc_bits != '0) || after_ff;
  assign pad_byte    = (acc_bits == '0) ? 8'h00 : 8'(acc << ((after_ff ? 4'd7 : 4'd8) - acc_bits));

  // number of an opening packet
  assign packet_open = p_beat.restart ? '0 : packet_next;

  // bytes of a closing beat, formed apart from the byte chain
  assign close_count = (pad ? 5'd1 : 5'd0) + (p_beat.eph ? 5'd2 : 5'd0);

  always_comb begin
    emit_data  = '0;
    emit_count = '0;
    if (p_valid && !o_stall) begin
      if (p_beat.op == COP_CLOSE) begin
        if (pad) begin
          emit_data[7:0] = pad_byte;
          emit_count     = 5'd1;
        end
        if (p_beat.eph) begin
          emit_data  = emit_data | (AXI_DATA_W'(16'h92ff) << (8 * int'(emit_count)));
          emit_count = emit_count + 5'd2;
        end
      end else if (p_beat.op == COP_OPEN && p_beat.sop) begin
        emit_data  = AXI_DATA_W'({packet_open[7:0], packet_open[15:8], 8'h04, 8'h00, 8'h91, 8'hff});
        emit_count = 5'd6;
      end else begin
        for (int i = 0; i < int'(BYTES_STEP); i++) begin
          emit_data[8*i+:8] = step_bytes[i];
        end
        emit_count = step_count;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      p_valid      <= 1'b0;
      p_beat       <= '0;
      p_bits       <= '0;
      p_left       <= '0;
      take         <= '0;
      p_more       <= 1'b0;
      step_sent    <= '0;
      acc          <= '0;
      acc_bits     <= '0;
      after_ff     <= 1'b0;
      packet_bytes <= '0;
      packet_next  <= '0;
      packet_bits  <= '0;
      o_valid      <= 1'b0;
      o_data       <= '0;
      o_count      <= '0;
      done         <= 1'b0;
      done_packet  <= '0;
      done_bytes   <= '0;
      done_plain   <= '0;
    end else begin
      done <= 1'b0;
      if (!o_stall) begin
        o_valid <= emit_count != '0;
        o_data  <= emit_data;
        o_count <= emit_count;
      end

      // the packer state moves whenever the packer holds a beat
      if (p_valid && !o_stall) begin
        if (p_beat.op == COP_CLOSE) begin
          acc <= '0;
          acc_bits <= '0;
          after_ff <= 1'b0;
          done <= 1'b1;
          done_packet <= packet_next - 1'b1;
          done_bytes <= packet_bytes + 32'(step_sent) + 32'(close_count);
          done_plain   <= ((packet_bits + 32'd7) >> 3) + (p_beat.sop ? 32'd6 : 32'd0) +
                          (p_beat.eph ? 32'd2 : 32'd0);
          packet_bytes <= '0;
          step_sent <= '0;
        end else begin
          // A step's byte count is added one step later, to keep the adder
          // off the end of the byte chain.
          acc          <= rest;
          acc_bits     <= rest_bits;
          after_ff     <= rest_ff;
          packet_bytes <= (p_beat.op == COP_OPEN) ? 32'd0 : packet_bytes + 32'(step_sent);
          if (p_beat.op == COP_OPEN) begin
            packet_next <= packet_open + 1'b1;
          end
          step_sent <= emit_count;
        end
      end

      if (p_more && !o_stall) begin
        p_bits <= p_bits << PACK_W;
        p_left <= next_left;
        take   <= (next_left > BEAT_LEN_W'(PACK_W)) ? TAKE_W'(PACK_W) : TAKE_W'(next_left);
        p_more <= next_left > BEAT_LEN_W'(PACK_W);
      end else if (advance) begin
        p_valid <= in_valid;
        p_beat  <= in_beat;
        p_bits  <= in_bits << (BEAT_W - int'(in_len));
        p_left  <= in_len;
        take    <= (in_len > BEAT_LEN_W'(PACK_W)) ? TAKE_W'(PACK_W) : TAKE_W'(in_len);
        p_more  <= in_valid && (in_len > BEAT_LEN_W'(PACK_W));
        if (in_valid) begin
          packet_bits <= plain_bits;
        end
      end
    end
  end

  // header bits of the packet before stuffing, for the rate stage's cut
  assign plain_bits = ((in_beat.op == COP_OPEN) ? 32'd0 : packet_bits) + 32'(in_len);

  assign out_valid  = !DRY && o_valid;
  assign out_data   = o_data;
  assign out_count  = o_count;
  assign busy       = p_valid || o_valid;

endmodule
