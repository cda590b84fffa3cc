// =============================================================================
// hd_ctrl_regs.sv
// APB register file, staging words and counters
// =============================================================================

module hd_ctrl_regs
  import hd_pkg::*;
  import hd_ctrl_pkg::*;
#(
    parameter int unsigned NUM_CODERS  = NUM_CODERS_DEF,
    parameter int unsigned CB_MAX_LOG2 = CB_MAX_LOG2_DEF,
    parameter int unsigned LEVELS_MAX  = LEVELS_MAX_DEF
) (
    input logic clk,
    input logic rst_n,

    hd_apb_if.slave apb,
    output logic    irq,

    // staging copy into the descriptor queue
    input  logic              queue_full,
    output logic              copy_start,
    output logic              copy_write,
    output logic [WORD_W-1:0] copy_word,
    output logic [      31:0] copy_data,
    output logic              copy_done,

    // status queue head
    input  logic       status_valid,
    input  logic       status_arriving,
    input  hd_status_t status_head,
    output logic       status_pop,

    // state and commands
    input  logic [COUNT_W-1:0] queue_count,
    input  logic [COUNT_W-1:0] status_count,
    input  logic               busy,
    input  logic               halted,
    output logic               cmd_abort,
    output logic               cmd_resume,
    output logic               cmd_flush,
    output logic [ ADDR_W-1:0] work_base,
    output logic [       31:0] slot_size,

    // interrupt events
    input logic ev_done,
    input logic ev_error,
    input logic ev_halted,
    input logic ev_space,

    // performance counter inputs
    input logic [CODERS_MAX-1:0] lane_busy,
    input logic [CODERS_MAX-1:0] lane_mq_active
);

  // ---------------------------------------------------------------------------
  // APB phases
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    SUB_IDLE,
    SUB_COPY,
    SUB_END
  } submit_state_e;

  submit_state_e        submit_state;
  logic          [ 6:0] copy_index;
  logic                 setup;
  logic                 access;
  logic                 write_fire;
  logic          [11:0] address;
  logic          [31:0] byte_mask;
  logic                 submit_access;
  logic                 submit_refused;
  logic                 pop_refused;
  logic                 work_access;
  logic                 work_refused;
  logic                 desc_access;

  assign setup = apb.psel && !apb.penable;
  assign access = apb.psel && apb.penable;
  assign address = {apb.paddr[11:2], 2'b00};
  assign byte_mask = {{8{apb.pstrb[3]}}, {8{apb.pstrb[2]}}, {8{apb.pstrb[1]}}, {8{apb.pstrb[0]}}};
  assign desc_access = (address >= REG_DESC_FIRST) && (address <= REG_DESC_LAST);
  assign submit_access = access && apb.pwrite && (address == REG_SUBMIT);
  assign submit_refused = submit_access && (submit_state == SUB_IDLE) && queue_full;
  assign pop_refused = (address == REG_STAT_POP) && !status_valid && !status_arriving;
  assign work_access = (address == REG_WORK_BASE) || (address == REG_SLOT_SIZE);
  assign work_refused = work_access && (busy || (queue_count != '0));

  always_comb begin
    if (submit_access) begin
      apb.pready = rst_n && (submit_refused || (submit_state == SUB_END));
    end else begin
      apb.pready = rst_n && access;
    end
  end

  assign apb.pslverr = apb.pready && apb.pwrite && (submit_refused || pop_refused || work_refused);
  assign write_fire  = apb.pready && apb.pwrite && !apb.pslverr;

  // ---------------------------------------------------------------------------
  // Submit copy
  // ---------------------------------------------------------------------------

  // The bus is stalled for the whole copy, so the staging words cannot change
  // under it.
  logic [DESC_WORDS-1:0][31:0] staging;

  assign copy_start = submit_access && (submit_state == SUB_IDLE) && !queue_full;
  assign copy_write = (submit_state == SUB_COPY);
  assign copy_word  = copy_index;
  assign copy_data  = staging[copy_index];
  assign copy_done  = copy_write && (copy_index == 7'(DESC_WORDS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      submit_state <= SUB_IDLE;
      copy_index   <= '0;
    end else begin
      case (submit_state)
        SUB_IDLE: begin
          if (copy_start) begin
            submit_state <= SUB_COPY;
            copy_index   <= '0;
          end
        end
        SUB_COPY: begin
          copy_index <= copy_index + 7'd1;
          if (copy_done) begin
            submit_state <= SUB_END;
          end
        end
        default: begin
          submit_state <= SUB_IDLE;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Writable registers
  // ---------------------------------------------------------------------------

  logic [IRQ_CAUSES-1:0] irq_status;
  logic [IRQ_CAUSES-1:0] irq_enable;
  logic [IRQ_CAUSES-1:0] irq_events;
  logic [IRQ_CAUSES-1:0] irq_clear;
  // Command registers define only their low bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [          31:0] write_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [           2:0] ctrl_bits;
  logic                  perf_clear;

  assign write_data = apb.pwdata & byte_mask;
  assign ctrl_bits  = (write_fire && address == REG_CTRL) ? write_data[2:0] : '0;
  assign perf_clear = write_fire && (address == REG_PERF_CTRL) && write_data[0];
  assign cmd_abort  = ctrl_bits[0];
  assign cmd_resume = ctrl_bits[1];
  assign cmd_flush  = ctrl_bits[2];
  assign status_pop = write_fire && (address == REG_STAT_POP);

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [31:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staging <= '0;
    end else if (write_fire && desc_access) begin
      staging[address[8:2]-7'd64] <= merge(staging[address[8:2]-7'd64], apb.pwdata, byte_mask);
    end
  end

  // Base and size keep 16-byte granularity, so their low bits read as zero.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      work_base  <= '0;
      slot_size  <= '0;
      irq_enable <= '0;
    end else if (write_fire) begin
      case (address)
        REG_WORK_BASE:  work_base <= merge(work_base, apb.pwdata, byte_mask) & 32'hFFFF_FFF0;
        REG_SLOT_SIZE:  slot_size <= merge(slot_size, apb.pwdata, byte_mask) & 32'hFFFF_FFF0;
        REG_IRQ_ENABLE: irq_enable <= IRQ_CAUSES'(merge(32'(irq_enable), apb.pwdata, byte_mask));
        default:        ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------

  assign irq_events[IRQ_DONE] = ev_done;
  assign irq_events[IRQ_ERROR] = ev_error;
  assign irq_events[IRQ_HALTED] = ev_halted;
  assign irq_events[IRQ_SPACE] = ev_space;
  assign irq_clear = (write_fire && address == REG_IRQ_STATUS) ? IRQ_CAUSES'(write_data) : '0;

  logic irq_raised;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_raised <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_events;
      irq_raised <= |(irq_status & irq_enable);
    end
  end

  // The flop alone would stay high until the first clock edge of a reset, so
  // it is gated with rst_n. The flop is low whenever rst_n rises, so the gate
  // cannot pulse.
  assign irq = rst_n && irq_raised;

  // ---------------------------------------------------------------------------
  // Performance counters
  // ---------------------------------------------------------------------------

  localparam int unsigned LANE_COUNT_W = $clog2(CODERS_MAX + 1);

  logic [            31:0] perf_cycles;
  logic [            31:0] perf_coding;
  logic [            31:0] perf_lane_busy;
  logic [            31:0] perf_mq_active;
  logic [            31:0] perf_tiles;
  logic [LANE_COUNT_W-1:0] busy_lanes;
  logic [LANE_COUNT_W-1:0] active_lanes;

  always_comb begin
    busy_lanes   = '0;
    active_lanes = '0;
    for (int lane = 0; lane < NUM_CODERS; lane++) begin
      busy_lanes   = busy_lanes + LANE_COUNT_W'(lane_busy[lane]);
      active_lanes = active_lanes + LANE_COUNT_W'(lane_mq_active[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || perf_clear) begin
      perf_cycles    <= '0;
      perf_coding    <= '0;
      perf_lane_busy <= '0;
      perf_mq_active <= '0;
      perf_tiles     <= '0;
    end else begin
      perf_cycles    <= perf_cycles + 32'd1;
      perf_coding    <= perf_coding + 32'(busy_lanes != '0);
      perf_lane_busy <= perf_lane_busy + 32'(busy_lanes);
      perf_mq_active <= perf_mq_active + 32'(active_lanes);
      perf_tiles     <= perf_tiles + 32'(ev_done);
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  // Read data is taken in the setup phase, so the access phase needs no wait.
  logic [31:0] read_value;
  logic [31:0] build_word;
  logic [31:0] state_word;
  logic [31:0] info_word;

  assign build_word = {VERSION, 1'b0, 3'(LEVELS_MAX), 4'(CB_MAX_LOG2), 3'b000, 5'(NUM_CODERS)};
  assign state_word = {16'd0, status_count, queue_count, 6'd0, halted, busy};
  assign info_word  = {1'b1, 7'd0, status_head.code, status_head.tile};

  always_comb begin
    read_value = '0;
    if (desc_access) begin
      read_value = staging[address[8:2]-7'd64];
    end else begin
      case (address)
        REG_ID:             read_value = ID_VALUE;
        REG_BUILD:          read_value = build_word;
        REG_STATE:          read_value = state_word;
        REG_IRQ_STATUS:     read_value = 32'(irq_status);
        REG_IRQ_ENABLE:     read_value = 32'(irq_enable);
        REG_STAT_INFO:      read_value = status_valid ? info_word : '0;
        REG_STAT_BYTES:     read_value = status_valid ? status_head.bytes : '0;
        REG_STAT_FLAGS:     read_value = status_valid ? 32'(status_head.flags) : '0;
        REG_WORK_BASE:      read_value = work_base;
        REG_SLOT_SIZE:      read_value = slot_size;
        REG_PERF_CYCLES:    read_value = perf_cycles;
        REG_PERF_CODING:    read_value = perf_coding;
        REG_PERF_LANE_BUSY: read_value = perf_lane_busy;
        REG_PERF_MQ_ACTIVE: read_value = perf_mq_active;
        REG_PERF_TILES:     read_value = perf_tiles;
        default:            read_value = '0;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb.prdata <= '0;
    end else if (setup) begin
      apb.prdata <= read_value;
    end
  end

endmodule
