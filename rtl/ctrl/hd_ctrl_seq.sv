// =============================================================================
// hd_ctrl_seq.sv
// Tile slots, stage hand-off, completion and abort
// =============================================================================

module hd_ctrl_seq
  import hd_pkg::*;
  import hd_geom_pkg::*;
  import hd_ctrl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // commands and settings
    input  logic              cmd_abort,
    input  logic              cmd_resume,
    input  logic              cmd_flush,
    input  logic [ADDR_W-1:0] work_base,
    input  logic [      31:0] slot_size,
    output logic              busy,
    output logic              halted,
    output logic              ev_done,
    output logic              ev_error,
    output logic              ev_halted,
    output logic              flush,

    // descriptor queue
    output logic                         front_enable,
    output logic                         front_release,
    output logic                         order_pop,
    input  logic                         front_valid,
    input  logic       [DESC_SLOT_W-1:0] front_desc,
    input  hd_job_t                      front_job,
    output logic                         back_request,
    output logic       [DESC_SLOT_W-1:0] back_request_desc,
    output logic                         back_release,
    input  logic                         back_valid,
    input  hd_job_t                      back_job,
    output logic                         cancel,
    output logic                         desc_free,
    output logic       [DESC_SLOT_W-1:0] desc_free_index,
    output logic                         discard,
    output logic                         status_push,
    output hd_status_t                   status_entry,
    input  logic                         status_room,

    // validation
    output logic                    check_start,
    output logic                    commit,
    input  logic                    check_done,
    input  hd_refusal_e             check_reason,
    input  logic        [     15:0] check_tile_index,
    input  hd_box_t                 check_tile,
    input  logic        [BLOCK_W:0] check_blocks,
    input  logic        [     23:0] check_coef_stride,
    input  logic        [     23:0] check_code_stride,
    input  logic        [     23:0] check_table_stride,
    input  logic        [     31:0] check_code_offset,
    input  logic        [     31:0] check_table_offset,

    // stages
    hd_job_if.ctrl  job_ingest,
    hd_job_if.ctrl  job_dwt,
    hd_job_if.ctrl  job_quant,
    hd_job_if.ctrl  job_sched,
    hd_job_if.ctrl  job_rate,
    hd_job_if.ctrl  job_t2,
    hd_job_if.ctrl  job_cs,
    hd_done_if.ctrl done_front,
    hd_done_if.ctrl done_coding,
    hd_done_if.ctrl done_rate,
    hd_done_if.ctrl done_packet,

    // AXI errors and idle: 0 port A read, 1 port A write, 2 port B read, 3 port B write
    input logic [3:0]               axi_err_valid,
    input logic [3:0][AXI_ID_W-1:0] axi_err_id,
    input logic [3:0]               axi_idle
);

  localparam int unsigned FLUSH_HOLD = 8;
  localparam int unsigned FRONT_UNITS = 4;
  localparam int unsigned UNIT_INGEST = 0;
  localparam int unsigned UNIT_DWT = 1;
  localparam int unsigned UNIT_QUANT = 2;
  localparam int unsigned UNIT_SCHED = 3;
  localparam int unsigned PORT_A_READ = 0;
  localparam int unsigned PORT_A_WRITE = 1;
  localparam int unsigned PORT_B_READ = 2;
  localparam int unsigned PORT_B_WRITE = 3;

  typedef enum logic [1:0] {
    MODE_RUN,
    MODE_DRAIN,
    MODE_REPORT,
    MODE_HALT
  } mode_e;

  typedef enum logic [1:0] {
    BACK_NONE,
    BACK_RATE,
    BACK_PACKET
  } back_owner_e;

  function automatic logic [SLOT_W-1:0] next_slot(input logic [SLOT_W-1:0] slot);
    return (slot == SLOT_W'(TILE_SLOTS - 1)) ? '0 : slot + SLOT_W'(1);
  endfunction

  function automatic hd_job_t with_tile(input hd_job_t job, input logic [15:0] index,
                                        input hd_box_t box);
    hd_job_t result;
    result            = job;
    result.tile_index = index;
    result.tx0        = box.x0;
    result.ty0        = box.y0;
    result.tx1        = box.x1;
    result.ty1        = box.y1;
    return result;
  endfunction

  mode_e mode;
  logic  running;

  assign running = (mode == MODE_RUN);

  // ---------------------------------------------------------------------------
  // Tile slots
  // ---------------------------------------------------------------------------

  logic            [TILE_SLOTS-1:0]                  slot_busy;
  logic            [TILE_SLOTS-1:0][DESC_SLOT_W-1:0] slot_desc;
  logic            [TILE_SLOTS-1:0][            3:0] slot_seq;
  logic            [TILE_SLOTS-1:0][           15:0] slot_tile_index;
  hd_box_t         [TILE_SLOTS-1:0]                  slot_box;
  hd_slot_layout_t [TILE_SLOTS-1:0]                  slot_layout;
  logic            [TILE_SLOTS-1:0][            7:0] slot_flags;
  logic            [TILE_SLOTS-1:0]                  slot_front_done;
  logic            [TILE_SLOTS-1:0]                  slot_coding_done;
  logic            [TILE_SLOTS-1:0]                  slot_rate_done;

  logic            [    SLOT_W-1:0]                  new_slot;
  logic            [    SLOT_W-1:0]                  rate_slot;
  logic            [    SLOT_W-1:0]                  packet_slot;
  logic            [    SLOT_W-1:0]                  retire_slot;
  logic            [           3:0]                  seq_count;

  function automatic hd_token_t token_of(input logic [SLOT_W-1:0] slot,
                                         input logic [TILE_SLOTS-1:0][DESC_SLOT_W-1:0] descs,
                                         input logic [TILE_SLOTS-1:0][3:0] seqs);
    hd_token_t tok;
    tok.desc = descs[slot];
    tok.slot = slot;
    tok.seq  = seqs[slot];
    return tok;
  endfunction

  // ---------------------------------------------------------------------------
  // Validation and front hand-off
  // ---------------------------------------------------------------------------

  logic                   front_checked;
  logic                   verdict_ready;
  logic                   refuse;
  logic                   assign_slot;
  logic                   offering;
  logic [     SLOT_W-1:0] offer_slot;
  logic [FRONT_UNITS-1:0] taken;
  logic [FRONT_UNITS-1:0] handshake;
  logic [FRONT_UNITS-1:0] taken_next;
  logic                   refusal_write;
  logic                   packet_write;
  logic [     ADDR_W-1:0] slot_base;

  assign front_enable = (mode == MODE_RUN);
  assign check_start = front_valid && !front_checked && (mode == MODE_RUN);
  assign verdict_ready = front_valid && front_checked && check_done;
  assign refuse = verdict_ready && (check_reason != REF_NONE);
  assign assign_slot   = verdict_ready && (check_reason == REF_NONE) && !offering
      && !slot_busy[new_slot] && (mode == MODE_RUN) && !cancel;

  assign handshake[UNIT_INGEST] = job_ingest.valid && job_ingest.ready;
  assign handshake[UNIT_DWT] = job_dwt.valid && job_dwt.ready;
  assign handshake[UNIT_QUANT] = job_quant.valid && job_quant.ready;
  assign handshake[UNIT_SCHED] = job_sched.valid && job_sched.ready;
  assign taken_next = taken | handshake;

  // The descriptor leaves the loader as soon as it has a slot, so the next
  // one is loaded and validated while the front units still take this one.
  assign commit = assign_slot;
  assign order_pop = assign_slot || refusal_write;
  assign front_release = refusal_write || assign_slot;

  always_ff @(posedge clk) begin
    if (!rst_n || cancel) begin
      front_checked <= 1'b0;
    end else if (check_start) begin
      front_checked <= 1'b1;
    end else if (front_release) begin
      front_checked <= 1'b0;
    end
  end

  hd_job_t offer_job;

  always_ff @(posedge clk) begin
    if (assign_slot) begin
      offer_job <= front_job;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cancel) begin
      offering <= 1'b0;
      taken    <= '0;
    end else if (assign_slot) begin
      offering   <= 1'b1;
      offer_slot <= new_slot;
      taken      <= '0;
    end else if (offering) begin
      taken <= taken_next;
      if (taken_next == '1) begin
        offering <= 1'b0;
      end
    end
  end

  always_comb begin
    case (new_slot)
      2'd0:    slot_base = work_base;
      2'd1:    slot_base = work_base + slot_size;
      default: slot_base = work_base + (slot_size << 1);
    endcase
  end

  hd_job_t   front_offer;
  hd_token_t front_tok;

  assign front_offer = with_tile(offer_job, slot_tile_index[offer_slot], slot_box[offer_slot]);
  assign front_tok = token_of(offer_slot, slot_desc, slot_seq);

  assign job_ingest.valid = offering && !taken[UNIT_INGEST];
  assign job_dwt.valid = offering && !taken[UNIT_DWT];
  assign job_quant.valid = offering && !taken[UNIT_QUANT];
  assign job_sched.valid = offering && !taken[UNIT_SCHED];
  assign job_ingest.job = front_offer;
  assign job_dwt.job = front_offer;
  assign job_quant.job = front_offer;
  assign job_sched.job = front_offer;
  assign job_ingest.tok = front_tok;
  assign job_dwt.tok = front_tok;
  assign job_quant.tok = front_tok;
  assign job_sched.tok = front_tok;
  assign job_ingest.layout = slot_layout[offer_slot];
  assign job_dwt.layout = slot_layout[offer_slot];
  assign job_quant.layout = slot_layout[offer_slot];
  assign job_sched.layout = slot_layout[offer_slot];

  // ---------------------------------------------------------------------------
  // Rate and packet hand-off
  // ---------------------------------------------------------------------------

  back_owner_e              back_owner;
  logic        [SLOT_W-1:0] back_slot;
  logic                     rate_active;
  logic                     packet_active;
  logic                     rate_due;
  logic                     packet_due;
  logic                     rate_handshake;
  logic        [       1:0] packet_taken;
  logic        [       1:0] packet_handshake;
  logic        [       1:0] packet_taken_next;
  logic                     back_done;
  logic        [SLOT_W-1:0] ingest_slot;
  logic        [SLOT_W-1:0] front_oldest;
  logic        [SLOT_W-1:0] rate_current;
  logic        [SLOT_W-1:0] packet_current;

  assign rate_due   = slot_busy[rate_slot] && slot_coding_done[rate_slot] && !rate_active
      && !(offering && offer_slot == rate_slot);
  assign packet_due = slot_busy[packet_slot] && slot_rate_done[packet_slot] && !packet_active;

  assign rate_handshake = job_rate.valid && job_rate.ready;
  assign packet_handshake[0] = job_t2.valid && job_t2.ready;
  assign packet_handshake[1] = job_cs.valid && job_cs.ready;
  assign packet_taken_next = packet_taken | packet_handshake;
  assign back_done           = rate_handshake || (back_owner == BACK_PACKET && back_valid
      && packet_taken_next == '1);

  assign back_request = (back_owner != BACK_NONE) && !back_valid && (mode == MODE_RUN);
  assign back_request_desc = slot_desc[back_slot];
  assign back_release = back_done;

  always_ff @(posedge clk) begin
    if (!rst_n || cancel || !running) begin
      back_owner   <= BACK_NONE;
      back_slot    <= '0;
      packet_taken <= '0;
    end else if (back_owner == BACK_NONE) begin
      packet_taken <= '0;
      if (packet_due) begin
        back_owner <= BACK_PACKET;
        back_slot  <= packet_slot;
      end else if (rate_due) begin
        back_owner <= BACK_RATE;
        back_slot  <= rate_slot;
      end
    end else if (back_done) begin
      back_owner   <= BACK_NONE;
      packet_taken <= '0;
    end else if (back_owner == BACK_PACKET && back_valid) begin
      packet_taken <= packet_taken_next;
    end
  end

  hd_job_t         back_offer;
  hd_token_t       back_tok;
  hd_slot_layout_t back_layout;

  assign back_offer      = with_tile(back_job, slot_tile_index[back_slot], slot_box[back_slot]);
  assign back_tok        = token_of(back_slot, slot_desc, slot_seq);
  assign back_layout     = slot_layout[back_slot];

  assign job_rate.valid  = (back_owner == BACK_RATE) && back_valid;
  assign job_t2.valid    = (back_owner == BACK_PACKET) && back_valid && !packet_taken[0];
  assign job_cs.valid    = (back_owner == BACK_PACKET) && back_valid && !packet_taken[1];
  assign job_rate.job    = back_offer;
  assign job_t2.job      = back_offer;
  assign job_cs.job      = back_offer;
  assign job_rate.tok    = back_tok;
  assign job_t2.tok      = back_tok;
  assign job_cs.tok      = back_tok;
  assign job_rate.layout = back_layout;
  assign job_t2.layout   = back_layout;
  assign job_cs.layout   = back_layout;

  // ---------------------------------------------------------------------------
  // Completions
  // ---------------------------------------------------------------------------

  logic packet_ok;

  assign packet_ok = done_packet.valid && (done_packet.result.code == RES_OK);

  // Completions are discarded while an abort drains the stages.
  assign done_front.ready = 1'b1;
  assign done_coding.ready = 1'b1;
  assign done_rate.ready = 1'b1;
  assign done_packet.ready = !running || !packet_ok || status_room;

  assign packet_write = running && packet_ok && status_room;
  assign refusal_write = running && refuse && status_room && !packet_ok;

  // ---------------------------------------------------------------------------
  // Abort causes
  // ---------------------------------------------------------------------------

  logic                    error_valid;
  logic       [SLOT_W-1:0] error_slot;
  hd_result_e              error_code;
  logic       [      31:0] error_bytes;
  logic       [       7:0] error_flags;
  logic                    abort_start;
  logic                    cause_valid;
  logic       [SLOT_W-1:0] cause_slot;
  hd_result_e              cause_code;
  logic       [      31:0] cause_bytes;
  logic       [       7:0] cause_flags;

  // Done results first, then AXI errors in port order, so port A wins a tie
  always_comb begin
    error_valid = 1'b0;
    error_slot  = '0;
    error_code  = RES_ABORTED;
    error_bytes = '0;
    error_flags = '0;
    if (done_packet.valid && done_packet.result.code != RES_OK) begin
      error_valid = 1'b1;
      error_slot  = done_packet.tok.slot;
      error_code  = done_packet.result.code;
      error_bytes = done_packet.result.bytes;
      error_flags = done_packet.result.flags;
    end
    if (done_rate.valid && done_rate.result.code != RES_OK) begin
      error_valid = 1'b1;
      error_slot  = done_rate.tok.slot;
      error_code  = done_rate.result.code;
    end
    if (done_coding.valid && done_coding.result.code != RES_OK) begin
      error_valid = 1'b1;
      error_slot  = done_coding.tok.slot;
      error_code  = done_coding.result.code;
    end
    if (done_front.valid && done_front.result.code != RES_OK) begin
      error_valid = 1'b1;
      error_slot  = done_front.tok.slot;
      error_code  = done_front.result.code;
    end
    if (axi_err_valid[PORT_B_WRITE]) begin
      error_valid = 1'b1;
      error_code  = RES_AXI_B_WRITE;
      error_slot  = (axi_err_id[PORT_B_WRITE] == AXI_ID_W'(B_WR_CS)) ? packet_current : rate_slot;
    end
    if (axi_err_valid[PORT_B_READ]) begin
      error_valid = 1'b1;
      error_code = RES_AXI_B_READ;
      error_slot  = (axi_err_id[PORT_B_READ] == AXI_ID_W'(B_RD_RATE)) ? rate_current :
          packet_current;
    end
    if (axi_err_valid[PORT_A_WRITE]) begin
      error_valid = 1'b1;
      error_code  = RES_AXI_A_WRITE;
      error_slot  = front_oldest;
    end
    if (axi_err_valid[PORT_A_READ]) begin
      error_valid = 1'b1;
      error_code  = RES_AXI_A_READ;
      error_slot  = (axi_err_id[PORT_A_READ] == AXI_ID_W'(A_RD_INGEST)) ? ingest_slot : rate_slot;
    end
  end

  assign abort_start = running && (error_valid || (cmd_abort && busy));
  assign cancel      = abort_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cause_valid <= 1'b0;
    end else if (abort_start) begin
      cause_valid <= error_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (abort_start) begin
      // A client may name a tile that has already left, then the oldest one
      // takes the error.
      cause_slot  <= slot_busy[error_slot] ? error_slot : retire_slot;
      cause_code  <= error_code;
      cause_bytes <= error_bytes;
      cause_flags <= error_flags;
    end
  end

  // Tile owning each client's traffic
  always_comb begin
    logic [SLOT_W-1:0] slot;
    logic              found;
    front_oldest = ingest_slot;
    slot         = retire_slot;
    found        = 1'b0;
    for (int i = 0; i < TILE_SLOTS; i++) begin
      if (slot_busy[slot] && !slot_front_done[slot] && !found) begin
        front_oldest = slot;
        found        = 1'b1;
      end
      slot = next_slot(slot);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ingest_slot    <= '0;
      rate_current   <= '0;
      packet_current <= '0;
    end else begin
      if (handshake[UNIT_INGEST]) begin
        ingest_slot <= offer_slot;
      end
      if (rate_handshake) begin
        rate_current <= back_slot;
      end
      if (packet_handshake[1]) begin
        packet_current <= back_slot;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Abort sequence
  // ---------------------------------------------------------------------------

  logic [$clog2(FLUSH_HOLD + 1)-1:0] hold_count;
  logic [                       1:0] report_step;
  logic [                SLOT_W-1:0] report_slot;
  logic                              report_write;
  logic                              report_skip;
  logic                              report_last;

  assign report_skip  = (mode == MODE_REPORT) && !slot_busy[report_slot];
  assign report_write = (mode == MODE_REPORT) && slot_busy[report_slot] && status_room;
  assign report_last  = (report_step == 2'(TILE_SLOTS - 1)) && (report_skip || report_write);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode        <= MODE_RUN;
      hold_count  <= '0;
      report_step <= '0;
      report_slot <= '0;
    end else begin
      case (mode)
        MODE_RUN: begin
          if (abort_start) begin
            mode       <= MODE_DRAIN;
            hold_count <= '0;
          end
        end
        MODE_DRAIN: begin
          if (hold_count != ($clog2(FLUSH_HOLD + 1))'(FLUSH_HOLD)) begin
            hold_count <= hold_count + 1'b1;
          end else if (axi_idle == '1) begin
            mode        <= MODE_REPORT;
            report_step <= '0;
            report_slot <= retire_slot;
          end
        end
        // The ports are checked again after the entries, so that the flush
        // never ends while a unit still offers an address.
        MODE_REPORT: begin
          if (report_skip || report_write) begin
            report_step <= report_step + 2'd1;
            report_slot <= next_slot(report_slot);
            if (report_last && axi_idle == '1) begin
              mode <= MODE_HALT;
            end else if (report_last) begin
              mode       <= MODE_DRAIN;
              hold_count <= '0;
            end
          end
        end
        default: begin
          if (cmd_resume || cmd_flush) begin
            mode <= MODE_RUN;
          end
        end
      endcase
    end
  end

  assign flush     = (mode == MODE_DRAIN) || (mode == MODE_REPORT);
  assign halted    = (mode == MODE_HALT);
  assign ev_halted = (mode == MODE_REPORT) && report_last && (axi_idle == '1);
  assign discard   = halted && cmd_flush;
  assign busy      = (slot_busy != '0) || flush;

  // ---------------------------------------------------------------------------
  // Status writes and descriptor release
  // ---------------------------------------------------------------------------

  always_comb begin
    status_push     = 1'b0;
    status_entry    = '0;
    desc_free       = 1'b0;
    desc_free_index = '0;
    if (report_write) begin
      status_push        = 1'b1;
      status_entry.tile  = slot_tile_index[report_slot];
      status_entry.code  = RES_ABORTED;
      status_entry.flags = slot_flags[report_slot];
      if (cause_valid && cause_slot == report_slot) begin
        status_entry.code  = cause_code;
        status_entry.flags = slot_flags[report_slot] | cause_flags;
        status_entry.bytes = cause_bytes;
      end
      desc_free       = 1'b1;
      desc_free_index = slot_desc[report_slot];
    end else if (packet_write) begin
      status_push        = 1'b1;
      status_entry.tile  = slot_tile_index[done_packet.tok.slot];
      status_entry.code  = RES_OK;
      status_entry.flags = slot_flags[done_packet.tok.slot] | done_packet.result.flags;
      status_entry.bytes = done_packet.result.bytes;
      desc_free          = 1'b1;
      desc_free_index    = slot_desc[done_packet.tok.slot];
    end else if (refusal_write) begin
      status_push        = 1'b1;
      status_entry.tile  = check_tile_index;
      status_entry.code  = RES_REFUSED;
      status_entry.flags = 8'(check_reason);
      desc_free          = 1'b1;
      desc_free_index    = front_desc;
    end
  end

  assign ev_done  = status_push;
  assign ev_error = status_push && (status_entry.code != RES_OK);

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy        <= '0;
      slot_front_done  <= '0;
      slot_coding_done <= '0;
      slot_rate_done   <= '0;
      new_slot         <= '0;
      rate_slot        <= '0;
      packet_slot      <= '0;
      retire_slot      <= '0;
      rate_active      <= 1'b0;
      packet_active    <= 1'b0;
      seq_count        <= '0;
    end else begin
      if (assign_slot) begin
        slot_busy[new_slot]        <= 1'b1;
        slot_front_done[new_slot]  <= 1'b0;
        slot_coding_done[new_slot] <= 1'b0;
        slot_rate_done[new_slot]   <= 1'b0;
        new_slot                   <= next_slot(new_slot);
        seq_count                  <= seq_count + 4'd1;
      end

      if (running) begin
        if (done_front.valid) begin
          slot_front_done[done_front.tok.slot] <= 1'b1;
        end
        if (done_coding.valid) begin
          slot_coding_done[done_coding.tok.slot] <= 1'b1;
        end
        if (done_rate.valid) begin
          slot_rate_done[done_rate.tok.slot] <= 1'b1;
          rate_active                        <= 1'b0;
        end
        if (rate_handshake) begin
          rate_active <= 1'b1;
          rate_slot   <= next_slot(rate_slot);
        end
        if (back_owner == BACK_PACKET && back_done) begin
          packet_active <= 1'b1;
          packet_slot   <= next_slot(packet_slot);
        end
        if (packet_write) begin
          slot_busy[done_packet.tok.slot] <= 1'b0;
          packet_active                   <= 1'b0;
          retire_slot                     <= next_slot(retire_slot);
        end
      end

      if (report_write) begin
        slot_busy[report_slot] <= 1'b0;
      end

      // Every pointer restarts at the next slot in turn after an abort.
      if (ev_halted) begin
        rate_slot     <= new_slot;
        packet_slot   <= new_slot;
        retire_slot   <= new_slot;
        rate_active   <= 1'b0;
        packet_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (assign_slot) begin
      slot_desc[new_slot]                <= front_desc;
      slot_seq[new_slot]                 <= seq_count;
      slot_tile_index[new_slot]          <= check_tile_index;
      slot_box[new_slot]                 <= check_tile;
      slot_flags[new_slot]               <= '0;
      slot_layout[new_slot].base         <= slot_base;
      slot_layout[new_slot].code_base    <= slot_base + check_code_offset;
      slot_layout[new_slot].table_base   <= slot_base + check_table_offset;
      slot_layout[new_slot].coef_stride  <= check_coef_stride;
      slot_layout[new_slot].code_stride  <= check_code_stride;
      slot_layout[new_slot].table_stride <= check_table_stride;
      slot_layout[new_slot].blocks       <= check_blocks;
    end
    if (running && done_coding.valid) begin
      slot_flags[done_coding.tok.slot] <= slot_flags[done_coding.tok.slot]
          | done_coding.result.flags;
    end
    if (running && done_rate.valid) begin
      slot_flags[done_rate.tok.slot] <= slot_flags[done_rate.tok.slot] | done_rate.result.flags;
    end
  end

endmodule
