// =============================================================================
// hd_mq_code.sv
// MQ code register, raw packer, termination and area stop
// =============================================================================

module hd_mq_code
  import hd_pkg::*;
  import hd_mq_pkg::*;
#(
    parameter int unsigned PEND_DEPTH = 8,
    parameter int unsigned BYTE_DEPTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             flush,
    input logic [LEN_W-1:0] code_area,
    input logic             pterm,

    // one item a clock from the interval stage
    input  logic                     item_valid,
    output logic                     item_ready,
    input  hd_sym_op_e               item_op,
    input  logic                     item_d,
    input  logic                     item_term,
    input  logic                     item_raw_next,
    input  logic                     item_add,
    input  logic       [       15:0] item_qe,
    input  logic       [SHIFT_W-1:0] item_shift,
    input  logic       [       15:0] item_a,

    output logic        byte_valid,
    input  logic        byte_ready,
    output hd_mq_byte_t byte_data,

    output logic       len_valid,
    input  logic       len_ready,
    output hd_mq_len_t len_data
);

  localparam int unsigned C_W = 28;
  localparam int unsigned CT_W = 4;
  localparam logic [CT_W-1:0] CT_INIT = 4'd12;
  localparam logic [CT_W-1:0] RAW_FREE = 4'd8;
  localparam int unsigned BYTE_COUNT_W = $clog2(BYTE_DEPTH + 1);

  typedef enum logic [3:0] {
    CD_RUN,
    CD_SUM,
    CD_SET,
    CD_OUT1,
    CD_OUT2,
    CD_TAIL,
    CD_LAST,
    CD_RAW_END,
    CD_CLOSE,
    CD_ROLL,
    CD_STOP,
    CD_DROP
  } cd_state_e;

  // Coder state that a segment end or an area stop restarts from
  typedef struct packed {
    logic [C_W-1:0]  c;
    logic [CT_W-1:0] ct;
    logic [7:0]      b;
    logic            b_code;
    logic [15:0]     a;
    logic            raw;
    logic [7:0]      raw_c;
    logic [CT_W-1:0] raw_ct;
    logic            raw_hold;
  } coder_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------

  logic                           cd_valid;
  hd_sym_op_e                     cd_op;
  logic                           cd_d;
  logic                           cd_term;
  logic                           cd_raw_next;
  logic                           cd_add;
  logic        [            15:0] cd_qe;
  logic        [     SHIFT_W-1:0] cd_shift;
  logic        [            15:0] cd_a;
  cd_state_e                      cd_state;
  logic                           cd_space;
  logic                           cd_step;
  logic                           cd_done;
  logic                           rolling;

  // coder registers
  coder_t                         coder;
  coder_t                         snap;
  logic                           snap_valid;
  logic                           snap_term;
  logic        [       LEN_W-1:0] snap_count;
  logic        [      PASS_W-1:0] snap_kept;
  logic                           snap_last_ff;
  logic        [         C_W-1:0] temp_c;
  logic signed [             4:0] tail_bits;
  logic signed [             4:0] tail_left;
  logic        [       LEN_W-1:0] emitted;
  logic        [      PASS_W-1:0] pass_count;
  logic                           last_ff;

  // code register datapath
  logic                           shift_add;
  logic        [     SHIFT_W-1:0] shift_count;
  logic        [         C_W-1:0] c_sum;
  logic        [            16:0] c_low;
  logic        [        C_W-17:0] c_high_inc;
  logic        [         C_W-1:0] c_at;
  logic        [         C_W-1:0] c_out;
  logic        [         C_W-1:0] c_shifted;
  logic        [        CT_W-1:0] ct_shifted;
  logic        [             7:0] b_out;
  logic        [             7:0] b_emit;
  logic        [        CT_W-1:0] ct_byte;
  logic        [     SHIFT_W-1:0] rem_shift;
  logic                           shift_byte;
  logic                           shift_done;
  logic        [         C_W-1:0] c_set;

  // raw packer datapath
  logic        [        CT_W-1:0] raw_ct_next;
  logic        [             7:0] raw_new;
  logic                           raw_full;
  logic                           raw_pending;
  logic        [             7:0] raw_pad;

  // emission, area and queues
  logic                           emit_request;
  logic        [             7:0] emit_value;
  logic                           emit_valid;
  logic                           area_left;
  logic                           pass_fits;
  logic        [       LEN_W-1:0] room_q;
  logic                           room_stale_q;
  logic                           block_fresh_q;
  logic                           overflow_now;
  logic                           fifo_in_valid;
  logic                           fifo_in_ready;
  hd_mq_byte_t                    fifo_in_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // occupancy output of the shared FIFO is not needed here
  logic        [BYTE_COUNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           pend_push;
  logic        [             1:0] pend_kind;
  logic                           pend_dropped;
  logic                           pend_overflow;
  logic        [      PASS_W-1:0] pend_pass;
  logic        [       LEN_W-1:0] pend_count;
  logic                           pend_ready;
  logic                           pend_quiet;
  logic                           rewind;
  logic                           stop;
  logic                           len_byte_valid;
  logic        [             7:0] len_byte_data;

  // ---------------------------------------------------------------------------
  // Item register
  // ---------------------------------------------------------------------------

  assign cd_space   = fifo_in_ready && pend_ready;
  assign cd_step    = cd_valid && cd_space && ((cd_state != CD_STOP) || pend_quiet);
  assign item_ready = !cd_valid || (cd_step && cd_done);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      cd_valid <= 1'b0;
    end else if (item_ready) begin
      cd_valid <= item_valid;
    end
  end

  // A symbol that crosses two byte boundaries keeps its remaining shift here
  always_ff @(posedge clk) begin
    if (item_ready && item_valid) begin
      cd_op       <= item_op;
      cd_d        <= item_d;
      cd_term     <= item_term;
      cd_raw_next <= item_raw_next;
      cd_add      <= item_add;
      cd_qe       <= item_qe;
      cd_shift    <= item_shift;
      cd_a        <= item_a;
    end else if (cd_step && cd_state == CD_RUN && cd_op == SYM_CX && !shift_done) begin
      cd_add   <= 1'b0;
      cd_shift <= rem_shift;
    end
  end

  // ---------------------------------------------------------------------------
  // Code register: add, shift and at most one byte out a clock
  // ---------------------------------------------------------------------------

  always_comb begin
    shift_add   = cd_add;
    shift_count = cd_shift;
    if (cd_state == CD_OUT1 || cd_state == CD_OUT2 || cd_state == CD_TAIL) begin
      shift_add   = 1'b0;
      shift_count = SHIFT_W'(coder.ct);
    end
  end

  // Qe enters the low 16 bits and the upper bits only take the carry, so
  // their increment is formed beside the low add instead of after it.
  assign c_low      = {1'b0, coder.c[15:0]} + (shift_add ? {1'b0, cd_qe} : 17'd0);
  assign c_high_inc = coder.c[C_W-1:16] + 1'b1;
  assign c_sum      = {c_low[16] ? c_high_inc : coder.c[C_W-1:16], c_low[15:0]};
  assign shift_byte = (shift_count >= SHIFT_W'(coder.ct));
  assign c_at       = c_sum << coder.ct;
  assign rem_shift  = shift_count - SHIFT_W'(coder.ct);

  // byte out
  always_comb begin
    b_emit  = coder.b;
    b_out   = c_at[26:19];
    c_out   = c_at & C_W'(32'h7ffff);
    ct_byte = 4'd8;
    if (coder.b == 8'hff) begin
      b_out   = c_at[27:20];
      c_out   = c_at & C_W'(32'hfffff);
      ct_byte = 4'd7;
    end else if (c_at[27]) begin
      b_emit = coder.b + 8'd1;
      if (coder.b == 8'hfe) begin
        b_out   = {1'b0, c_at[26:20]};
        c_out   = c_at & C_W'(32'hfffff);
        ct_byte = 4'd7;
      end
    end
  end

  always_comb begin
    shift_done = 1'b1;
    c_shifted  = c_sum << shift_count;
    ct_shifted = coder.ct - CT_W'(shift_count);
    if (shift_byte) begin
      // A remainder of seven or more is kept for the next clock even when the
      // new byte takes eight bits, so the hold does not wait for the carry.
      if (rem_shift < SHIFT_W'(7)) begin
        c_shifted  = c_out << rem_shift;
        ct_shifted = ct_byte - CT_W'(rem_shift);
      end else begin
        c_shifted  = c_out;
        ct_shifted = ct_byte;
        shift_done = 1'b0;
      end
    end
  end

  // SETBITS of the flush
  always_comb begin
    c_set = coder.c | C_W'(32'hffff);
    if (c_set >= temp_c) begin
      c_set = c_set - C_W'(32'h8000);
    end
  end

  // Predictable termination moves out 12 - CT more bits of C a byte at a time
  assign tail_left   = tail_bits - 5'(ct_byte);

  // ---------------------------------------------------------------------------
  // Raw packer
  // ---------------------------------------------------------------------------

  // A completed 0xFF is held back, so a raw segment that ends right after it
  // can drop it, and the next byte carries seven bits.
  assign raw_ct_next = coder.raw_ct - 1'b1;
  assign raw_new     = coder.raw_c | (8'(cd_d) << raw_ct_next);
  assign raw_full    = (raw_ct_next == '0);
  assign raw_pending = !coder.raw_hold && (coder.raw_ct != RAW_FREE);
  assign raw_pad     = (coder.raw_ct[0] ? 8'haa : 8'h55) & 8'((9'd1 << coder.raw_ct) - 9'd1);

  // ---------------------------------------------------------------------------
  // Emission and area
  // ---------------------------------------------------------------------------

  always_comb begin
    emit_request = 1'b0;
    emit_value   = b_emit;
    case (cd_state)
      CD_RUN: begin
        if (cd_op == SYM_CX) begin
          emit_request = shift_byte && coder.b_code;
        end else if (cd_op == SYM_RAW) begin
          emit_request = coder.raw_hold || (raw_full && raw_new != 8'hff);
          emit_value   = coder.raw_hold ? 8'hff : raw_new;
        end
      end
      CD_OUT1, CD_OUT2, CD_TAIL: emit_request = coder.b_code;
      CD_LAST: begin
        emit_request = coder.b_code && (coder.b != 8'hff);
        emit_value   = coder.b;
      end
      CD_RAW_END: begin
        emit_request = raw_pending;
        emit_value   = coder.raw_c | raw_pad;
      end
      default: ;
    endcase
  end

  // The room left in the area is registered a clock late, so the compare
  // stays off the emission path. The byte emitted in that clock is taken
  // off, and a new block starts from the whole area. A rewind is followed by
  // a termination that always fits, so the room is not checked then.
  always_ff @(posedge clk) begin
    room_q <= code_area - emitted;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      room_stale_q  <= 1'b0;
      block_fresh_q <= 1'b1;
    end else begin
      room_stale_q  <= emit_valid;
      block_fresh_q <= pend_push && (pend_kind == 2'd2);
    end
  end

  // A byte past the area, or a pass end too close to it, stops the block
  assign area_left = block_fresh_q ? (code_area != '0) : (room_q > LEN_W'(room_stale_q));
  assign pass_fits = block_fresh_q ? (code_area >= LEN_W'(3)) :
      (room_q >= LEN_W'(3) + LEN_W'(room_stale_q) + LEN_W'(coder.raw_hold));
  assign overflow_now = !rolling && ((emit_request && !area_left) ||
      (cd_state == CD_RUN && cd_op == SYM_PASS_END && !cd_term && !pass_fits));
  assign emit_valid = cd_step && emit_request && (area_left || rolling);

  always_comb begin
    cd_done = 1'b0;
    case (cd_state)
      CD_RUN: begin
        case (cd_op)
          SYM_CX: cd_done = shift_done && !overflow_now;
          SYM_PASS_END: cd_done = !cd_term && !overflow_now;
          default: cd_done = !overflow_now;
        endcase
      end
      CD_CLOSE, CD_DROP: cd_done = 1'b1;
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Coder state machine
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      cd_state     <= CD_RUN;
      rolling      <= 1'b0;
      coder        <= '0;
      coder.ct     <= CT_INIT;
      coder.raw_ct <= RAW_FREE;
      temp_c       <= '0;
      snap_valid   <= 1'b0;
      snap_term    <= 1'b0;
    end else if (cd_step) begin
      case (cd_state)
        CD_RUN: begin
          if (overflow_now) begin
            cd_state <= CD_ROLL;
          end else begin
            case (cd_op)
              SYM_CX: begin
                coder.c  <= c_shifted;
                coder.ct <= ct_shifted;
                if (shift_byte) begin
                  coder.b      <= b_out;
                  coder.b_code <= 1'b1;
                end
              end
              SYM_RAW: begin
                coder.raw_hold <= raw_full && (raw_new == 8'hff);
                coder.raw_c    <= raw_full ? 8'h00 : raw_new;
                coder.raw_ct   <= !raw_full ? raw_ct_next : (raw_new == 8'hff) ? 4'd7 : RAW_FREE;
              end
              SYM_PASS_END: begin
                if (cd_term) begin
                  coder.a   <= cd_a;
                  tail_bits <= 5'sd12 - 5'(coder.ct);
                  if (coder.raw) begin
                    cd_state <= CD_RAW_END;
                  end else if (pterm) begin
                    cd_state <= (coder.ct < CT_INIT) ? CD_TAIL : CD_LAST;
                  end else begin
                    cd_state <= CD_SUM;
                  end
                end else begin
                  snap       <= coder;
                  snap.a     <= cd_a;
                  snap_valid <= 1'b1;
                  snap_term  <= 1'b0;
                end
              end
              SYM_BLOCK_END: begin
                snap_valid   <= 1'b0;
                coder        <= '0;
                coder.ct     <= CT_INIT;
                coder.raw_ct <= RAW_FREE;
              end
              default: ;
            endcase
          end
        end
        CD_SUM: begin
          temp_c   <= coder.c + C_W'(coder.a);
          cd_state <= CD_SET;
        end
        CD_SET: begin
          coder.c  <= c_set;
          cd_state <= CD_OUT1;
        end
        CD_OUT1, CD_OUT2: begin
          if (overflow_now) begin
            cd_state <= CD_ROLL;
          end else begin
            coder.c      <= c_shifted;
            coder.ct     <= ct_shifted;
            coder.b      <= b_out;
            coder.b_code <= 1'b1;
            cd_state     <= (cd_state == CD_OUT1) ? CD_OUT2 : CD_LAST;
          end
        end
        CD_TAIL: begin
          if (overflow_now) begin
            cd_state <= CD_ROLL;
          end else begin
            coder.c      <= c_shifted;
            coder.ct     <= ct_shifted;
            coder.b      <= b_out;
            coder.b_code <= 1'b1;
            tail_bits    <= tail_left;
            cd_state     <= (tail_left > 0) ? CD_TAIL : CD_LAST;
          end
        end
        CD_RAW_END: begin
          if (overflow_now) begin
            cd_state <= CD_ROLL;
          end else begin
            cd_state <= rolling ? CD_STOP : CD_CLOSE;
          end
        end
        CD_LAST: begin
          if (overflow_now) begin
            cd_state <= CD_ROLL;
          end else begin
            cd_state <= rolling ? CD_STOP : CD_CLOSE;
          end
        end
        CD_CLOSE: begin
          coder        <= '0;
          coder.ct     <= CT_INIT;
          coder.raw_ct <= RAW_FREE;
          coder.raw    <= cd_raw_next;
          snap_valid   <= 1'b1;
          snap_term    <= 1'b1;
          cd_state     <= CD_RUN;
        end
        CD_ROLL: begin
          rolling <= 1'b1;
          if (!snap_valid || snap_term) begin
            coder        <= '0;
            coder.ct     <= CT_INIT;
            coder.raw_ct <= RAW_FREE;
            cd_state     <= CD_STOP;
          end else begin
            coder     <= snap;
            tail_bits <= 5'sd12 - 5'(snap.ct);
            if (snap.raw) begin
              cd_state <= CD_RAW_END;
            end else if (pterm) begin
              cd_state <= (snap.ct < CT_INIT) ? CD_TAIL : CD_LAST;
            end else begin
              cd_state <= CD_SUM;
            end
          end
        end
        CD_STOP: cd_state <= CD_DROP;
        default: begin
          if (cd_op == SYM_BLOCK_END) begin
            rolling      <= 1'b0;
            snap_valid   <= 1'b0;
            coder        <= '0;
            coder.ct     <= CT_INIT;
            coder.raw_ct <= RAW_FREE;
            cd_state     <= CD_RUN;
          end
        end
      endcase
    end
  end

  // snapshot bookkeeping beside the coder state
  always_ff @(posedge clk) begin
    if (cd_step && cd_state == CD_RUN && cd_op == SYM_PASS_END && !cd_term && !overflow_now) begin
      snap_count   <= emitted;
      snap_kept    <= pass_count + 1'b1;
      snap_last_ff <= last_ff;
    end else if (cd_step && cd_state == CD_CLOSE) begin
      snap_count   <= emitted;
      snap_kept    <= pass_count + 1'b1;
      snap_last_ff <= last_ff;
    end
  end

  // ---------------------------------------------------------------------------
  // Byte and pass counts
  // ---------------------------------------------------------------------------

  assign rewind = cd_step && (cd_state == CD_ROLL);
  assign stop   = cd_step && (cd_state == CD_STOP);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      emitted    <= '0;
      pass_count <= '0;
      last_ff    <= 1'b0;
    end else begin
      if (pend_push && pend_kind == 2'd2) begin
        emitted <= '0;
      end else if (rewind) begin
        emitted <= snap_valid ? snap_count : '0;
      end else if (emit_valid) begin
        emitted <= emitted + 1'b1;
      end
      if (rewind) begin
        last_ff <= snap_valid && snap_last_ff;
      end else if (emit_valid) begin
        last_ff <= (emit_value == 8'hff);
      end
      if (pend_push && pend_kind == 2'd2) begin
        pass_count <= '0;
      end else if (pend_push && pend_kind != 2'd2) begin
        pass_count <= pass_count + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Queue entries
  // ---------------------------------------------------------------------------

  always_comb begin
    pend_push     = 1'b0;
    pend_kind     = 2'd0;
    pend_dropped  = 1'b0;
    pend_overflow = 1'b0;
    pend_pass     = pass_count;
    if (cd_step) begin
      case (cd_state)
        CD_RUN: begin
          if (cd_op == SYM_PASS_END && !cd_term && !overflow_now) begin
            pend_push = 1'b1;
          end else if (cd_op == SYM_BLOCK_END) begin
            pend_push = 1'b1;
            pend_kind = 2'd2;
          end
        end
        CD_CLOSE: begin
          pend_push = 1'b1;
          pend_kind = 2'd1;
        end
        CD_DROP: begin
          if (cd_op == SYM_PASS_END) begin
            pend_push    = 1'b1;
            pend_dropped = 1'b1;
          end else if (cd_op == SYM_BLOCK_END) begin
            pend_push     = 1'b1;
            pend_kind     = 2'd2;
            pend_overflow = 1'b1;
            pend_pass     = snap_valid ? snap_kept : '0;
          end
        end
        default: ;
      endcase
    end
  end

  // A held 0xFF is a completed byte of a raw pass, so it counts in N_p
  assign pend_count = emitted + LEN_W'(cd_state == CD_RUN && coder.raw_hold);

  always_comb begin
    fifo_in_valid      = emit_valid;
    fifo_in_data.kind  = CODE_BYTE;
    fifo_in_data.value = LEN_W'(emit_value);
    if (rewind) begin
      fifo_in_valid      = 1'b1;
      fifo_in_data.kind  = CODE_SEEK;
      fifo_in_data.value = snap_valid ? snap_count : '0;
    end else if (pend_push && pend_kind == 2'd2) begin
      fifo_in_valid      = 1'b1;
      fifo_in_data.kind  = CODE_END;
      fifo_in_data.value = LEN_W'(pend_overflow);
    end
  end

  hd_fifo #(
      .WIDTH($bits(hd_mq_byte_t)),
      .DEPTH(BYTE_DEPTH)
  ) u_byte_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (fifo_in_valid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in_data),
      .out_valid(byte_valid),
      .out_ready(byte_ready),
      .out_data (byte_data),
      .count    (fifo_count)
  );

  // The length queue sees each byte a clock after it leaves, which keeps its
  // 0xFF match off the code register path.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      len_byte_valid <= 1'b0;
    end else begin
      len_byte_valid <= emit_valid;
    end
  end

  always_ff @(posedge clk) begin
    len_byte_data <= emit_value;
  end

  hd_mq_len #(
      .DEPTH(PEND_DEPTH)
  ) u_len (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .push_valid    (pend_push),
      .push_ready    (pend_ready),
      .push_kind     (pend_kind),
      .push_pass     (pend_pass),
      .push_count    (pend_count),
      .push_dropped  (pend_dropped),
      .push_overflow (pend_overflow),
      .quiet         (pend_quiet),
      .byte_valid    (len_byte_valid),
      .byte_data     (len_byte_data),
      .snap_count    (snap_count),
      .snap_valid    (snap_valid),
      .rewind_valid  (rewind),
      .rewind_last_ff(snap_valid && snap_last_ff),
      .stop_valid    (stop),
      .stop_kept     (snap_valid ? snap_kept : '0),
      .stop_count    (emitted),
      .len_valid     (len_valid),
      .len_ready     (len_ready),
      .len_data      (len_data)
  );

endmodule
