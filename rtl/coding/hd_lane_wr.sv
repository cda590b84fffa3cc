// =============================================================================
// hd_lane_wr.sv
// Port B writer for code bytes and pass tables
// =============================================================================

module hd_lane_wr
  import hd_pkg::*;
  import hd_mq_pkg::*;
#(
    parameter int unsigned OUTSTANDING  = 4,
    parameter int unsigned BUFFER_BEATS = 8,
    parameter int unsigned BLOCKS       = 2
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Block addresses, queued at the block start. Both start on a beat, so
    // their low bits are only checked.
    output logic              ready,
    input  logic              start,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ADDR_W-1:0] code_addr,
    input  logic [ADDR_W-1:0] table_addr,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic        code_valid,
    output logic        code_ready,
    input  hd_mq_byte_t code_data,

    input  logic           table_valid,
    output logic           table_ready,
    input  hd_table_line_t table_data,

    // one pulse a block, in start order, after its last write response
    output logic done,

    hd_axi_wr_if.client axi
);

  localparam int unsigned BEAT_BYTES = AXI_STRB_W;
  localparam int unsigned LANE_BITS = $clog2(BEAT_BYTES);
  localparam int unsigned BURST_W = $clog2(AXI_LEN_MAX);
  localparam int unsigned OUT_W = $clog2(OUTSTANDING + 1);
  localparam int unsigned BEAT_COUNT_W = $clog2(BUFFER_BEATS + 1);
  localparam int unsigned BEAT_PTR_W = $clog2(BUFFER_BEATS);
  localparam int unsigned BEAT_ADDR_W = ADDR_W - LANE_BITS;
  localparam int unsigned BLOCK_COUNT_W = $clog2(BLOCKS + 1);
  localparam int unsigned TALLY_W = 6;

  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_CODE,
    PHASE_TABLE
  } phase_e;

  // Both areas of a block start on a beat, so only beat addresses are kept.
  typedef struct packed {
    logic [BEAT_ADDR_W-1:0] code;
    logic [BEAT_ADDR_W-1:0] table_start;
  } block_addr_t;

  // The strobes of a beat are one run of byte lanes
  typedef struct packed {
    logic [LANE_BITS-1:0] first;
    logic [LANE_BITS-1:0] last;
  } span_t;

  typedef logic [AXI_DATA_W-1:0] beat_data_t;

  typedef struct packed {
    logic [ADDR_W-1:0]  addr;
    logic [BURST_W-1:0] len;
  } burst_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------

  phase_e                          phase;
  logic        [       ADDR_W-1:0] cursor;

  // blocks started and blocks waiting for their responses
  block_addr_t                     addr_in;
  block_addr_t                     addr_head;
  logic                            addr_valid;
  logic                            addr_pop;
  logic                            mark_push;
  logic                            mark_valid;
  logic        [      TALLY_W-1:0] mark_head;
  logic        [      TALLY_W-1:0] bursts_queued;
  logic        [      TALLY_W-1:0] bursts_retired;
  logic                            burst_dropped;
  logic                            table_end;
  /* verilator lint_off UNUSEDSIGNAL */
  // room of the block queues, checked by the bound checker
  logic                            addr_in_ready;
  logic                            mark_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [BLOCK_COUNT_W-1:0] addr_count;
  logic        [BLOCK_COUNT_W-1:0] mark_count;

  // beat assembly
  logic                            asm_open;
  logic        [    LANE_BITS-1:0] asm_first;
  logic        [    LANE_BITS-1:0] asm_lane;
  logic                            code_take;
  logic                            code_byte;
  logic                            code_break;

  // beat and burst bookkeeping
  logic                            beat_push;
  span_t                           beat_span_in;
  logic        [       ADDR_W-1:0] beat_addr;
  logic                            burst_close;
  logic                            burst_open;
  logic        [       ADDR_W-1:0] burst_addr;
  logic        [      BURST_W-1:0] burst_beats;
  logic                            burst_full;
  logic                            beat_ready;
  logic                            beat_out_valid;
  logic                            beat_out_ready;
  logic        [   BEAT_PTR_W-1:0] beat_head;
  logic        [   BEAT_PTR_W-1:0] beat_tail;
  logic        [ BEAT_COUNT_W-1:0] beat_count;
  /* verilator lint_off UNUSEDSIGNAL */
  // occupancy output of the shared FIFO is not needed here
  logic        [              1:0] aw_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            aw_push;
  burst_t                          aw_in;
  logic                            aw_ready;
  logic                            aw_valid;
  burst_t                          aw_head;
  logic                            space;

  // beat buffer
  beat_data_t  [ BUFFER_BEATS-1:0] beat_data;
  span_t       [ BUFFER_BEATS-1:0] beat_span;

  // write data and responses
  logic                            len_push;
  logic                            len_room;
  logic                            len_valid;
  logic        [      BURST_W-1:0] len_head;
  logic        [        OUT_W-1:0] len_count;
  logic        [      BURST_W-1:0] w_beat;
  logic        [        OUT_W-1:0] outstanding;
  logic                            bready_q;
  logic                            aw_hold;
  logic                            aw_pop;
  logic                            drop_beat;
  logic                            discard;
  logic                            dropping;

  // ---------------------------------------------------------------------------
  // Stream phases
  // ---------------------------------------------------------------------------

  // Room for one beat and one burst lets every input step finish in a clock
  assign space       = beat_ready && aw_ready;
  assign code_ready  = (phase == PHASE_CODE) && space;
  assign table_ready = (phase == PHASE_TABLE) && space;
  assign code_take   = code_valid && code_ready;
  assign code_byte   = code_take && (code_data.kind == CODE_BYTE);
  assign code_break  = code_take && (code_data.kind != CODE_BYTE);
  assign asm_lane    = cursor[LANE_BITS-1:0];
  assign table_end   = table_valid && table_ready && table_data.last;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      phase <= PHASE_IDLE;
    end else begin
      case (phase)
        PHASE_IDLE: begin
          if (addr_valid) begin
            phase <= PHASE_CODE;
          end
        end
        PHASE_CODE: begin
          if (code_take && code_data.kind == CODE_END) begin
            phase <= PHASE_TABLE;
          end
        end
        default: begin
          if (table_end) begin
            phase <= PHASE_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (phase == PHASE_IDLE && addr_valid) begin
      cursor <= {addr_head.code, LANE_BITS'(0)};
    end else if (code_byte) begin
      cursor <= cursor + 1'b1;
    end else if (code_take && code_data.kind == CODE_SEEK) begin
      cursor <= {addr_head.code, LANE_BITS'(0)} + ADDR_W'(code_data.value);
    end else if (code_take && code_data.kind == CODE_END) begin
      cursor <= {addr_head.table_start, LANE_BITS'(0)};
    end else if (table_valid && table_ready) begin
      cursor <= cursor + ADDR_W'(BEAT_BYTES);
    end
  end

  // ---------------------------------------------------------------------------
  // Blocks in flight
  // ---------------------------------------------------------------------------

  // The next block's bytes may follow a table whose responses are still out.
  // Bursts are counted as queued and as answered or dropped, and a block is
  // done when the answered count reaches the count after its last burst. One
  // write ID returns responses in order, and the two counts never differ by
  // more than the queued and outstanding bursts, so six bits do not wrap
  // within a block.
  assign ready = ((BLOCK_COUNT_W + 1)'(addr_count) + (BLOCK_COUNT_W + 1)'(mark_count) <
      (BLOCK_COUNT_W + 1)'(BLOCKS)) && !dropping;
  assign addr_in.code = code_addr[ADDR_W-1:LANE_BITS];
  assign addr_in.table_start = table_addr[ADDR_W-1:LANE_BITS];
  assign addr_pop = table_end;
  assign mark_push = table_end;
  assign burst_dropped = dropping && aw_valid && !aw_hold;
  assign done = mark_valid && (bursts_retired == mark_head);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bursts_queued  <= '0;
      bursts_retired <= '0;
    end else begin
      bursts_queued <= bursts_queued + TALLY_W'(aw_push);
      bursts_retired <= bursts_retired + TALLY_W'(axi.bvalid && axi.bready) +
          TALLY_W'(burst_dropped);
    end
  end

  hd_fifo #(
      .WIDTH($bits(block_addr_t)),
      .DEPTH(BLOCKS)
  ) u_blocks (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (start),
      .in_ready (addr_in_ready),
      .in_data  (addr_in),
      .out_valid(addr_valid),
      .out_ready(addr_pop),
      .out_data (addr_head),
      .count    (addr_count)
  );

  hd_fifo #(
      .WIDTH(TALLY_W),
      .DEPTH(BLOCKS)
  ) u_marks (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (mark_push),
      .in_ready (mark_ready),
      .in_data  (bursts_queued + TALLY_W'(aw_push)),
      .out_valid(mark_valid),
      .out_ready(done),
      .out_data (mark_head),
      .count    (mark_count)
  );

  // ---------------------------------------------------------------------------
  // Beat assembly
  // ---------------------------------------------------------------------------

  // Code bytes are written straight into the free beat at the tail of the
  // buffer, which a push then hands to the write channel. An open beat
  // remembers only the lane of its first byte.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      asm_open <= 1'b0;
    end else if (code_byte) begin
      asm_open <= (asm_lane != LANE_BITS'(BEAT_BYTES - 1));
    end else if (code_break) begin
      asm_open <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (code_byte && !asm_open) begin
      asm_first <= asm_lane;
    end
  end

  // A full beat, or the partial beat ahead of a seek or the block end
  always_comb begin
    beat_push          = 1'b0;
    beat_span_in.first = asm_open ? asm_first : asm_lane;
    beat_span_in.last  = asm_lane;
    beat_addr          = {cursor[ADDR_W-1:LANE_BITS], {LANE_BITS{1'b0}}};
    if (code_byte) begin
      beat_push = (asm_lane == LANE_BITS'(BEAT_BYTES - 1));
    end else if (code_break) begin
      beat_push         = asm_open;
      beat_span_in.last = asm_lane - 1'b1;
    end else if (table_valid && table_ready) begin
      beat_push          = 1'b1;
      beat_span_in.first = '0;
      beat_span_in.last  = '0;
      for (int k = 1; k < BEAT_BYTES; k++) begin
        if (table_data.strb[k]) begin
          beat_span_in.last = LANE_BITS'(k);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bursts
  // ---------------------------------------------------------------------------

  // A burst closes when it fills the beat buffer, ahead of a 4 KB boundary
  // and at every break in the address sequence. The buffer is kept at eight
  // beats, which covers about a thousand clocks of code bytes, so lane bursts
  // are shorter than the port allows.
  assign burst_full = beat_push && ((burst_open && burst_beats == BURST_W'(BUFFER_BEATS - 2)) ||
      (beat_addr[11:LANE_BITS] == '1));
  assign burst_close = burst_full || ((burst_open || beat_push) && (code_break ||
      (table_valid && table_ready && table_data.last)));
  assign aw_push = burst_close;

  always_comb begin
    aw_in.addr = burst_open ? burst_addr : beat_addr;
    aw_in.len  = burst_open ? (beat_push ? burst_beats + 1'b1 : burst_beats) : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      burst_open  <= 1'b0;
      burst_beats <= '0;
    end else if (burst_close) begin
      burst_open  <= 1'b0;
      burst_beats <= '0;
    end else if (beat_push) begin
      burst_open  <= 1'b1;
      burst_beats <= burst_open ? burst_beats + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_push && !burst_open) begin
      burst_addr <= beat_addr;
    end
  end

  // A flush drops every burst whose address was not offered yet, with its
  // beats. An address already offered stays valid until it is taken.
  // Dropping goes on after a short flush until the buffers hold nothing of
  // the abandoned block, and the next block waits for it.
  assign dropping  = flush || discard;
  assign drop_beat = dropping && (len_count == '0) && beat_out_valid && !axi.awvalid && !aw_hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discard <= 1'b0;
    end else if (flush) begin
      discard <= 1'b1;
    end else if (!aw_valid && !beat_out_valid && !aw_hold) begin
      discard <= 1'b0;
    end
  end
  assign beat_out_ready = (axi.wvalid && axi.wready) || drop_beat;

  // ---------------------------------------------------------------------------
  // Beat buffer
  // ---------------------------------------------------------------------------

`ifdef HD_MEMORY_TABLE
  $info("hd_memory %m.u_beats fifo depth %0d width %0d flops", BUFFER_BEATS,
        AXI_DATA_W + 2 * LANE_BITS);
`endif

  function automatic logic [BEAT_PTR_W-1:0] next_beat(input logic [BEAT_PTR_W-1:0] ptr);
    return (ptr == BEAT_PTR_W'(BUFFER_BEATS - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // A flush keeps the buffer, whose beats the drop path then takes out.
  assign beat_ready     = (beat_count != BEAT_COUNT_W'(BUFFER_BEATS));
  assign beat_out_valid = (beat_count != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_head  <= '0;
      beat_tail  <= '0;
      beat_count <= '0;
    end else begin
      if (beat_push) begin
        beat_tail <= next_beat(beat_tail);
      end
      if (beat_out_valid && beat_out_ready) begin
        beat_head <= next_beat(beat_head);
      end
      beat_count <= beat_count + BEAT_COUNT_W'(beat_push) -
          BEAT_COUNT_W'(beat_out_valid && beat_out_ready);
    end
  end

  // Only the tail beat is written, and it is free whenever a byte or a line
  // is taken, because both wait for room in the buffer.
  always_ff @(posedge clk) begin
    for (int e = 0; e < BUFFER_BEATS; e++) begin
      if (beat_tail == BEAT_PTR_W'(e)) begin
        for (int k = 0; k < BEAT_BYTES; k++) begin
          if ((code_byte && asm_lane == LANE_BITS'(k)) || (table_valid && table_ready)) begin
            beat_data[e][8*k+:8] <= (phase == PHASE_TABLE) ? table_data.data[8*k+:8] :
                code_data.value[7:0];
          end
        end
        if (beat_push) begin
          beat_span[e] <= beat_span_in;
        end
      end
    end
  end

  hd_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(2)
  ) u_bursts (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (aw_push),
      .in_ready (aw_ready),
      .in_data  (aw_in),
      .out_valid(aw_valid),
      .out_ready(aw_pop),
      .out_data (aw_head),
      .count    (aw_count)
  );

  // ---------------------------------------------------------------------------
  // AXI channels
  // ---------------------------------------------------------------------------

  assign axi.awvalid = aw_valid && len_room && (outstanding < OUT_W'(OUTSTANDING)) &&
      (!dropping || aw_hold);
  assign aw_pop = (axi.awvalid && axi.awready) || (dropping && aw_valid && !aw_hold);
  assign axi.awaddr = aw_head.addr;
  assign axi.awlen = 8'(aw_head.len);

  // lengths of the bursts whose address was sent, for WLAST
  assign len_push = axi.awvalid && axi.awready;

  hd_fifo #(
      .WIDTH(BURST_W),
      .DEPTH(OUTSTANDING)
  ) u_lens (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (len_push),
      .in_ready (len_room),
      .in_data  (aw_head.len),
      .out_valid(len_valid),
      .out_ready(axi.wvalid && axi.wready && axi.wlast),
      .out_data (len_head),
      .count    (len_count)
  );

  assign axi.wvalid = len_valid && beat_out_valid;
  assign axi.wdata  = beat_data[beat_head];
  assign axi.wlast  = (w_beat == len_head);

  always_comb begin
    for (int k = 0; k < BEAT_BYTES; k++) begin
      axi.wstrb[k] = (LANE_BITS'(k) >= beat_span[beat_head].first) &&
          (LANE_BITS'(k) <= beat_span[beat_head].last);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_beat <= '0;
    end else if (axi.wvalid && axi.wready) begin
      w_beat <= axi.wlast ? '0 : w_beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      bready_q    <= 1'b0;
      aw_hold     <= 1'b0;
    end else begin
      bready_q <= 1'b1;
      aw_hold <= axi.awvalid && !axi.awready;
      outstanding <= outstanding + OUT_W'(axi.awvalid && axi.awready) -
          OUT_W'(axi.bvalid && axi.bready);
    end
  end

  assign axi.bready = bready_q;

endmodule
