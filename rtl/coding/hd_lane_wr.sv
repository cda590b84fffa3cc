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

    // block addresses, queued at the block start
    output logic              ready,
    input  logic              start,
    input  logic [ADDR_W-1:0] code_addr,
    input  logic [ADDR_W-1:0] table_addr,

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
  localparam int unsigned BLOCK_COUNT_W = $clog2(BLOCKS + 1);
  localparam int unsigned TALLY_W = 6;

  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_CODE,
    PHASE_TABLE
  } phase_e;

  typedef struct packed {
    logic [ADDR_W-1:0] code;
    logic [ADDR_W-1:0] table_start;
  } block_addr_t;

  typedef struct packed {
    logic [AXI_STRB_W-1:0] strb;
    logic [AXI_DATA_W-1:0] data;
  } beat_t;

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
  logic        [   AXI_DATA_W-1:0] asm_data;
  logic        [   AXI_STRB_W-1:0] asm_strb;
  logic        [    LANE_BITS-1:0] asm_lane;
  logic                            code_take;
  logic                            code_byte;
  logic                            code_break;

  // beat and burst bookkeeping
  logic                            beat_push;
  beat_t                           beat_in;
  logic        [       ADDR_W-1:0] beat_addr;
  logic                            burst_close;
  logic                            burst_open;
  logic        [       ADDR_W-1:0] burst_addr;
  logic        [      BURST_W-1:0] burst_beats;
  logic                            burst_full;
  logic                            beat_ready;
  logic                            beat_out_valid;
  logic                            beat_out_ready;
  beat_t                           beat_out;
  /* verilator lint_off UNUSEDSIGNAL */
  // occupancy outputs of the shared FIFOs are not needed here
  logic        [ BEAT_COUNT_W-1:0] beat_count;
  logic        [              1:0] aw_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            aw_push;
  burst_t                          aw_in;
  logic                            aw_ready;
  logic                            aw_valid;
  burst_t                          aw_head;
  logic                            space;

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
      cursor <= addr_head.code;
    end else if (code_byte) begin
      cursor <= cursor + 1'b1;
    end else if (code_take && code_data.kind == CODE_SEEK) begin
      cursor <= addr_head.code + ADDR_W'(code_data.value);
    end else if (code_take && code_data.kind == CODE_END) begin
      cursor <= addr_head.table_start;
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
  assign addr_in.code = code_addr;
  assign addr_in.table_start = table_addr;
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

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      asm_strb <= '0;
    end else if (code_byte) begin
      asm_strb <= (asm_lane == LANE_BITS'(BEAT_BYTES - 1)) ? '0 : asm_strb | (AXI_STRB_W'(1) << asm_lane);
    end else if (code_break) begin
      asm_strb <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (code_byte) begin
      asm_data[asm_lane*8+:8] <= code_data.value[7:0];
    end
  end

  // A full beat, or the partial beat ahead of a seek or the block end
  always_comb begin
    beat_push    = 1'b0;
    beat_in.data = asm_data;
    beat_in.strb = asm_strb;
    beat_addr    = {cursor[ADDR_W-1:LANE_BITS], {LANE_BITS{1'b0}}};
    if (code_byte) begin
      beat_push = (asm_lane == LANE_BITS'(BEAT_BYTES - 1));
      beat_in.data[asm_lane*8+:8] = code_data.value[7:0];
      beat_in.strb = asm_strb | (AXI_STRB_W'(1) << asm_lane);
    end else if (code_break) begin
      beat_push = (asm_strb != '0);
    end else if (table_valid && table_ready) begin
      beat_push    = 1'b1;
      beat_in.data = table_data.data;
      beat_in.strb = table_data.strb;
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

  hd_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(BUFFER_BEATS)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (beat_push),
      .in_ready (beat_ready),
      .in_data  (beat_in),
      .out_valid(beat_out_valid),
      .out_ready(beat_out_ready),
      .out_data (beat_out),
      .count    (beat_count)
  );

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
  assign axi.wdata  = beat_out.data;
  assign axi.wstrb  = beat_out.strb;
  assign axi.wlast  = (w_beat == len_head);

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
