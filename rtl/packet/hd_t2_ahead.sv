// =============================================================================
// hd_t2_ahead.sv
// Read-ahead of block state, pass tables and code bytes
// =============================================================================

module hd_t2_ahead
  import hd_pkg::*;
  import hd_t2_pkg::*;
#(
    parameter int unsigned ITEMS = 16
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                flush,
    input  logic                [LAYERS_MAX-1:0] every,
    input  logic                [   ADDR_W-1:0] table_base,
    input  logic                [         23:0] table_stride,
    input  logic                [   ADDR_W-1:0] code_base,
    input  logic                [         23:0] code_stride,
    // walk steps
    input  logic                                step_valid,
    output logic                                step_ready,
    input  hd_t2_step_t                         step,
    // block state
    output logic                                blk_rd_en,
    output logic                [  BLOCK_W-1:0] blk_rd_addr,
    input  hd_t2_state_t                        blk_rd_data,
    input  logic                                blk_crowded,
    // fill records of the marking walks
    output logic                [          3:0] fill_layer,
    output logic                [  BLOCK_W-1:0] fill_block,
    output logic                                fill_take,
    input  logic                                fill_hit,
    input  logic                [   PASS_W-1:0] fill_passes,
    input  logic                [    LEN_W-1:0] fill_bytes,
    // reads of pass entries and code bytes, and the end of each body in
    // their order, which reads nothing
    output logic                                req_valid,
    input  logic                                req_ready,
    output logic                [   ADDR_W-1:0] req_addr,
    output logic                [    LEN_W-1:0] req_bytes,
    output logic                                req_body,
    output logic                                req_end,
    // steps in walk order towards the block step
    output logic                                item_valid,
    input  logic                                item_ready,
    output hd_t2_entry_t                        item,
    output logic                                busy
);

  // ---------------------------------------------------------------------------
  // Blocks in flight
  // ---------------------------------------------------------------------------

  // A packet's walks visit the same blocks, and the next packet of the same
  // precinct visits them again. A block step of the marking, code or body
  // walk writes the block's state, so a step of the same block may read it
  // only after that step has left the block step. The blocks of such steps
  // between the state read and the block step are kept here in walk order.
  localparam int unsigned FLIGHT = ITEMS + 2;
  localparam int unsigned FPTR_W = $clog2(FLIGHT);

  logic [FLIGHT-1:0]               f_valid;
  logic [FLIGHT-1:0][BLOCK_W-1:0] f_block;
  logic [FPTR_W-1:0]               f_wr;
  logic [FPTR_W-1:0]               f_rd;
  logic                            f_push;
  logic                            f_pop;
  logic                            hazard;
  logic                            writer_in;

  assign writer_in = step.kind == WK_BLOCK && step.walk != WM_LAYOUT;

  always_comb begin
    hazard = 1'b0;
    for (int i = 0; i < int'(FLIGHT); i++) begin
      if (f_valid[i] && f_block[i] == step.block) hazard = 1'b1;
    end
    // a full list stops every block step
    if (f_valid[f_wr]) hazard = 1'b1;
  end

  function automatic logic [FPTR_W-1:0] f_next(input logic [FPTR_W-1:0] ptr);
    return (ptr == FPTR_W'(FLIGHT - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      f_valid <= '0;
      f_block <= '0;
      f_wr    <= '0;
      f_rd    <= '0;
    end else begin
      if (f_push) begin
        f_valid[f_wr] <= 1'b1;
        f_block[f_wr] <= step.block;
        f_wr          <= f_next(f_wr);
      end
      if (f_pop) begin
        f_valid[f_rd] <= 1'b0;
        f_rd          <= f_next(f_rd);
      end
    end
  end

  assign f_pop = item_valid && item_ready && item.step.kind == WK_BLOCK &&
                 item.step.walk != WM_LAYOUT;

  // ---------------------------------------------------------------------------
  // Walk intake and block state read
  // ---------------------------------------------------------------------------

  logic         s1_valid;
  hd_t2_entry_t s1;
  logic         s1_go;
  logic         s1_mark;
  logic         s2_valid;
  hd_t2_entry_t s2;
  logic         s2_go;
  logic         fill_quiet;
  logic         accept;
  logic         queue_ready;

  assign s1_mark     = s1.step.kind == WK_BLOCK && s1.step.walk == WM_MARK;
  assign s1_go       = s1_valid && (!s2_valid || s2_go) && !(s1_mark && fill_quiet);
  assign step_ready  = (!s1_valid || s1_go) && !(step.kind == WK_BLOCK && (hazard || blk_crowded));
  assign accept      = step_valid && step_ready;
  assign f_push      = accept && writer_in;
  assign blk_rd_en   = accept && step.kind == WK_BLOCK;
  assign blk_rd_addr = step.block;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid <= 1'b0;
      s1       <= '0;
    end else begin
      if (accept) begin
        s1_valid <= 1'b1;
        s1       <= '0;
        s1.step  <= step;
      end else if (s1_go) begin
        s1_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fill record and slot addresses
  // ---------------------------------------------------------------------------

  // The record head is read one clock after the layer address is given, so
  // the address follows the walk's next step: a marking step is followed
  // only by steps of its own packet. The head moves one clock after a take,
  // so the lookup that follows a take waits one clock.
  logic [3:0] layer_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      layer_q <= '0;
    end else if (step_valid) begin
      layer_q <= step.layer;
    end
  end

  assign fill_layer = step_valid ? step.layer : layer_q;
  assign fill_block = s1.step.block;
  assign fill_take  = s1_go && s1_mark && fill_hit;

  // A body step reads the block's code bytes and every other step its pass
  // table, so one multiplier forms the slot address of either.
  logic              s1_body;
  logic [ADDR_W-1:0] s1_base;
  logic [      23:0] s1_stride;
  logic [ADDR_W-1:0] s2_slot;

  assign s1_body   = s1.step.walk == WM_BODY;
  assign s1_base   = s1_body ? code_base : table_base;
  assign s1_stride = s1_body ? code_stride : table_stride;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s2_valid   <= 1'b0;
      s2         <= '0;
      s2_slot    <= '0;
      fill_quiet <= 1'b0;
    end else begin
      fill_quiet <= fill_take;
      if (s1_go) begin
        s2_valid <= 1'b1;
        s2       <= s1;
        if (s1.step.kind == WK_BLOCK) begin
          s2.blk <= blk_rd_data;
          if (s1_mark) begin
            s2.blk.s.filled <= fill_take;
            if (fill_take) begin
              s2.blk.s.new_passes <= fill_passes;
              s2.blk.s.new_length <= fill_bytes;
            end
          end
        end
        s2_slot  <= s1_base + ADDR_W'(s1.step.block) * ADDR_W'(s1_stride);
      end else if (s2_go) begin
        s2_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read request
  // ---------------------------------------------------------------------------

  logic          s2_read;
  logic          s2_end;
  logic          now;
  logic          every_step;
  // the state's own copy of the final length is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  hd_blk_state_t b;
  /* verilator lint_on UNUSEDSIGNAL */

  assign b          = s2.blk.s;
  assign now        = b.new_passes > b.done_passes;
  assign every_step = every[s2.step.layer] || (b.passes == b.done_passes);
  assign s2_end     = s2.step.kind == WK_END;

  // A marking step reads the rest of the block's passes, unless it takes a
  // fill record or every pass. A code step reads its new passes only where
  // the component's style may end a codeword segment inside them.
  always_comb begin
    s2_read   = 1'b0;
    req_body  = 1'b0;
    req_addr  = s2_slot + ADDR_W'(16) + (ADDR_W'(b.done_passes) << 3);
    req_bytes = LEN_W'(b.new_passes - b.done_passes) << 3;
    case (s2.step.walk)
      WM_MARK: begin
        s2_read   = !b.filled && !every_step;
        req_bytes = LEN_W'(b.passes - b.done_passes) << 3;
      end
      WM_CODE: s2_read = now && s2.step.multi;
      WM_BODY: begin
        s2_read   = now && (b.new_length != b.done_length);
        req_body  = 1'b1;
        req_addr  = s2_slot + ADDR_W'(b.done_length);
        req_bytes = b.new_length - b.done_length;
      end
      default: ;
    endcase
    if (s2.step.kind != WK_BLOCK) begin
      s2_read = 1'b0;
    end
  end

  assign req_end = s2_end;

  assign req_valid = s2_valid && (s2_read || s2_end) && queue_ready;
  assign s2_go     = s2_valid && queue_ready && (!(s2_read || s2_end) || req_ready);

  // ---------------------------------------------------------------------------
  // Steps waiting for their pass entries
  // ---------------------------------------------------------------------------

  // The queue keeps the block state at the widths of the block memory.
  typedef struct packed {
    hd_t2_step_t   step;
    logic          read;
    hd_t2_stored_t blk;
  } queued_t;

  hd_t2_entry_t               queue_in;
  queued_t                    queue_out;
  logic [$clog2(ITEMS+1)-1:0] queued;

  always_comb begin
    queue_in      = s2;
    queue_in.read = s2_read && (s2.step.walk != WM_BODY);
  end

  hd_fifo #(
      .WIDTH($bits(queued_t)),
      .DEPTH(ITEMS)
  ) u_items (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (s2_go),
      .in_ready (queue_ready),
      .in_data  (queued_t'{step: queue_in.step, read: queue_in.read, blk: state_narrow(queue_in.blk)}),
      .out_valid(item_valid),
      .out_ready(item_ready),
      .out_data (queue_out),
      .count    (queued)
  );

  assign item.step = queue_out.step;
  assign item.read = queue_out.read;
  assign item.blk  = state_widen(queue_out.blk);

  assign busy = s1_valid || s2_valid || (queued != '0);

endmodule
