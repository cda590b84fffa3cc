// =============================================================================
// hd_rate_slots.sv
// Block records and three contribution slots a block
// =============================================================================

module hd_rate_slots
  import hd_pkg::*;
  import hd_rate_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          flush,
    input  logic           [         1:0] role_hi,
    input  logic           [         1:0] role_lo,
    input  logic           [         1:0] role_trial,
    // block taken by the source
    input  logic                          read,
    input  logic           [ BLOCK_W-1:0] read_block,
    output hd_rate_block_t                rec,
    output hd_rate_slot_t                 hi_slot,
    output hd_rate_slot_t                 lo_slot,
    output hd_rate_slot_t                 trial_slot,
    output logic           [FILLED_W-1:0] filled,
    // block records from the loader
    input  logic                          info_valid,
    input  logic           [ BLOCK_W-1:0] info_k,
    input  logic           [  PASS_W-1:0] info_passes,
    input  logic           [ PLANE_W-1:0] info_zero_planes,
    input  logic           [   CACHE_W:0] info_base,
    // every block's slots set to its committed end
    input  logic                          prepare,
    input  logic           [   BLOCK_W:0] blocks,
    output logic                          prepare_busy,
    // contribution of a marked block, and a committed one
    input  logic                          mark_write,
    input  logic           [ BLOCK_W-1:0] mark_block,
    input  hd_rate_slot_t                 mark_slot,
    input  logic           [  PASS_W-1:0] mark_lo_passes,
    input  logic                          sent_write,
    // block moved by a fill step, and its new point
    input  logic                          fill_mark,
    input  logic           [ BLOCK_W-1:0] fill_mark_block,
    input  hd_rate_slot_t                 fill_slot,
    // block moved by fill step 1, whose move holds if the step's check fits
    input  logic                          bound_mark,
    input  logic           [ BLOCK_W-1:0] bound_mark_block,
    input  logic           [ ROUND_W-1:0] bound_round
);

  localparam int unsigned SLOTS = 3;
  // memories of whole slots, for the upper and the trial slot
  localparam int unsigned FULL = 2;
  // a third queue entry leaves fewer clocks lost to queue stalls
  localparam int unsigned WRITE_QUEUE = 3;
  // The source decides on the read data in the clock it arrives, which a
  // 2,048-word macro delivers 1.7 ns later than a 1,024-word one. The slots
  // feed the longest paths, the Lblock width of a contribution among them,
  // so they take 512-word macros, which deliver 0.9 ns sooner still.
  localparam int unsigned MACRO_DEPTH_MAX = 1024;
  localparam int unsigned SLOT_DEPTH_MAX = 512;

  // ---------------------------------------------------------------------------
  // Stored words
  // ---------------------------------------------------------------------------

  // A block's bytes never pass its code-byte area, at most 31,168 bytes with
  // 64 x 64 blocks and 50 coded planes, so lengths are stored in 15 bits.
  localparam int unsigned STORED_LEN_W = 15;

  typedef struct packed {
    logic [PASS_W-1:0]       passes;
    logic [STORED_LEN_W-1:0] length;
    logic [PASS_W-1:0]       segments;
    logic [WIDTH_W-1:0]      width;
    logic [PASS_W-1:0]       open_pass;
    logic [STORED_LEN_W-1:0] open_byte;
  } slot_store_t;

  // The fill mark of the layer in hand shares the record's word.
  typedef struct packed {
    logic [FILLED_W-1:0]     filled;
    logic [PASS_W-1:0]       passes;
    logic [PLANE_W-1:0]      zero_planes;
    logic [CACHE_W:0]        base;
    logic [PASS_W-1:0]       sent_passes;
    logic [STORED_LEN_W-1:0] sent_bytes;
    logic [4:0]              lblock;
  } block_store_t;

  // the bound checker asserts that no length bit is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slot_store_t narrow_slot(input hd_rate_slot_t slot);
    slot_store_t stored;
    stored.passes    = slot.passes;
    stored.length    = STORED_LEN_W'(slot.length);
    stored.segments  = slot.segments;
    stored.width     = slot.width;
    stored.open_pass = slot.open_pass;
    stored.open_byte = STORED_LEN_W'(slot.open_byte);
    return stored;
  endfunction

  function automatic block_store_t narrow_block(input hd_rate_block_t block,
                                                input logic [FILLED_W-1:0] mark);
    block_store_t stored;
    stored.filled      = mark;
    stored.passes      = block.passes;
    stored.zero_planes = block.zero_planes;
    stored.base        = block.base;
    stored.sent_passes = block.sent_passes;
    stored.sent_bytes  = STORED_LEN_W'(block.sent_bytes);
    stored.lblock      = block.lblock;
    return stored;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic hd_rate_slot_t widen_slot(input slot_store_t stored);
    hd_rate_slot_t slot;
    slot.passes    = stored.passes;
    slot.length    = LEN_W'(stored.length);
    slot.segments  = stored.segments;
    slot.width     = stored.width;
    slot.open_pass = stored.open_pass;
    slot.open_byte = LEN_W'(stored.open_byte);
    return slot;
  endfunction

  // the fill mark is read apart
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic hd_rate_block_t widen_block(input block_store_t stored);
    hd_rate_block_t block;
    block.passes      = stored.passes;
    block.zero_planes = stored.zero_planes;
    block.base        = stored.base;
    block.sent_passes = stored.sent_passes;
    block.sent_bytes  = LEN_W'(stored.sent_bytes);
    block.lblock      = stored.lblock;
    return block;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic                          rd_en;
  logic           [ BLOCK_W-1:0] rd_addr;
  logic                          rec_wr_en;
  logic           [ BLOCK_W-1:0] rec_wr_addr;
  hd_rate_block_t                rec_wr_data;
  logic           [   SLOTS-1:0] slot_wr_en;
  logic           [ BLOCK_W-1:0] slot_wr_addr;
  hd_rate_slot_t  [   SLOTS-1:0] slot_wr_data;
  logic           [FILLED_W-1:0] rec_wr_filled;
  logic                          fill_held;
  logic           [ BLOCK_W-1:0] fill_held_block;
  logic           [   BLOCK_W:0] prep_k;
  logic                          prep_reading;
  logic                          prep_have;
  logic           [ BLOCK_W-1:0] prep_have_k;
  logic           [    FULL+1:0] crowded;
  block_store_t                  rec_stored;

  // Records and slots are read as the source takes an operation, for the
  // preparation pass, and for the record of a block that a kept fill trial
  // of step 2 marks, which the source does not hold by then.
  assign rd_en   = read || prep_reading || fill_mark;
  assign rd_addr = prep_reading ? prep_k[BLOCK_W-1:0] : fill_mark ? fill_mark_block : read_block;

  // ---------------------------------------------------------------------------
  // Memories
  // ---------------------------------------------------------------------------

  // Along a row of a band, a read and the write-back of the block before it
  // meet different parity banks. Where they meet one bank, across bands or
  // rows, the write waits in its bank's queue, and the next operation waits
  // a clock so that the queue drains.

  hd_ram_banked #(
      .WIDTH    ($bits(block_store_t)),
      .DEPTH    (BLOCKS_MAX),
      .QUEUE    (WRITE_QUEUE),
      .DEPTH_MAX(MACRO_DEPTH_MAX)
  ) u_records (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rec_stored),
      .wr_en  (rec_wr_en),
      .wr_addr(rec_wr_addr),
      .wr_data(narrow_block(rec_wr_data, rec_wr_filled)),
      .crowded(crowded[FULL+1])
  );

  // Only the pass count of the lower slot is ever read, so two memories
  // hold whole slots, the upper and the trial one, and a narrow one the
  // lower pass count. A kept trial swaps the two whole memories. A rejected
  // bisection trial leaves its contribution in the trial memory as the new
  // lower slot, and its pass count is read there until the block is marked
  // again, when the mark writes the count to the narrow memory beside the
  // trial that replaces it. Every rejection toggles a flag stored with the
  // count, so a count written before the last rejection is known as old. A
  // bisection sweep marks every block, so no count is two rejections old.
  typedef struct packed {
    logic              flag;
    logic [PASS_W-1:0] passes;
  } lower_store_t;

  logic                       hi_memory;
  logic                       hi_memory_q;
  logic                       lower_flag;
  logic                       lower_flag_q;
  logic          [       1:0] role_hi_q;
  logic          [       1:0] role_lo_q;
  logic          [  FULL-1:0] full_wr_en;
  hd_rate_slot_t [  FULL-1:0] full_wr_data;
  slot_store_t   [  FULL-1:0] full_stored;
  hd_rate_slot_t [  FULL-1:0] full_rd_data;
  logic                       lower_wr_en;
  logic          [PASS_W-1:0] lower_wr_passes;
  lower_store_t               lower_stored;

  // The roles change together, so a change of the upper role is a kept
  // trial and a change of the lower role a rejected one.
  assign hi_memory  = hi_memory_q ^ (role_hi != role_hi_q);
  assign lower_flag = lower_flag_q ^ (role_lo != role_lo_q);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      role_hi_q    <= 2'd0;
      role_lo_q    <= 2'd1;
      hi_memory_q  <= 1'b0;
      lower_flag_q <= 1'b0;
    end else begin
      role_hi_q    <= role_hi;
      role_lo_q    <= role_lo;
      hi_memory_q  <= hi_memory;
      lower_flag_q <= lower_flag;
    end
  end

  always_comb begin
    for (int f = 0; f < int'(FULL); f++) begin
      full_wr_en[f]   = (1'(f) == hi_memory) ? slot_wr_en[role_hi] : slot_wr_en[role_trial];
      full_wr_data[f] = (1'(f) == hi_memory) ? slot_wr_data[role_hi] : slot_wr_data[role_trial];
    end
  end

  for (genvar f = 0; f < FULL; f++) begin : g_slot
    hd_ram_banked #(
        .WIDTH    ($bits(slot_store_t)),
        .DEPTH    (BLOCKS_MAX),
        .QUEUE    (WRITE_QUEUE),
        .DEPTH_MAX(SLOT_DEPTH_MAX)
    ) u_slot (
        .clk    (clk),
        .rst_n  (rst_n),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(full_stored[f]),
        .wr_en  (full_wr_en[f]),
        .wr_addr(slot_wr_addr),
        .wr_data(narrow_slot(full_wr_data[f])),
        .crowded(crowded[f])
    );

    assign full_rd_data[f] = widen_slot(full_stored[f]);
  end

  hd_ram_banked #(
      .WIDTH    ($bits(lower_store_t)),
      .DEPTH    (BLOCKS_MAX),
      .QUEUE    (WRITE_QUEUE),
      .DEPTH_MAX(SLOT_DEPTH_MAX)
  ) u_lower (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(lower_stored),
      .wr_en  (lower_wr_en),
      .wr_addr(slot_wr_addr),
      .wr_data({lower_flag, lower_wr_passes}),
      .crowded(crowded[FULL])
  );

  assign rec = widen_block(rec_stored);

  assign filled = rec_stored.filled;

  assign hi_slot = full_rd_data[hi_memory];
  assign trial_slot = full_rd_data[!hi_memory];

  always_comb begin
    lo_slot = '0;
    lo_slot.passes = (lower_stored.flag == lower_flag) ? lower_stored.passes :
                                                         full_rd_data[!hi_memory].passes;
  end

  // ---------------------------------------------------------------------------
  // Preparation between layers
  // ---------------------------------------------------------------------------

  // The source takes no operation while a write queue has one entry left,
  // which costs a clock where blocks of one parity meet it twice.
  assign prepare_busy = prep_reading || prep_have || (crowded != '0);

  // Every block's upper slot starts a layer empty at its committed end, and
  // its lower slot spans all of its passes.

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      prep_k       <= '0;
      prep_reading <= 1'b0;
      prep_have    <= 1'b0;
      prep_have_k  <= '0;
    end else begin
      if (prepare) begin
        prep_k       <= '0;
        prep_reading <= blocks != '0;
      end else if (prep_reading) begin
        prep_k       <= prep_k + 1'b1;
        prep_reading <= prep_k + 1'b1 != blocks;
      end
      prep_have   <= prep_reading;
      prep_have_k <= prep_k[BLOCK_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Committed ends
  // ---------------------------------------------------------------------------

  // A committed block's record is written a clock after its code operation,
  // because its Lblock comes late in that clock from the slot macros' read
  // data. No operation reads the block in the clock of the write (asserted).
  logic                         sent_held;
  logic           [BLOCK_W-1:0] sent_block;
  block_store_t                 sent_rec;
  slot_store_t                  sent_slot;
  hd_rate_block_t               sent_base;
  hd_rate_slot_t                sent_point;
  logic           [WIDTH_W-1:0] sent_need;
  logic           [        4:0] sent_lblock;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      sent_held <= 1'b0;
      fill_held <= 1'b0;
    end else begin
      sent_held <= sent_write;
      fill_held <= fill_mark;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_mark) begin
      fill_held_block <= fill_mark_block;
    end
  end

  always_ff @(posedge clk) begin
    if (sent_write) begin
      sent_block <= mark_block;
      sent_rec   <= narrow_block(rec, filled);
      sent_slot  <= narrow_slot(trial_slot);
    end
  end

  always_comb begin
    sent_base   = widen_block(sent_rec);
    sent_point  = widen_slot(sent_slot);
    sent_need   = contribution_width(sent_point);
    sent_lblock = (5'(sent_need) > sent_base.lblock) ? 5'(sent_need) : sent_base.lblock;
  end

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------

  // A marked block leaves its contribution in the trial slot, and a kept
  // fill trial moves its one block's upper slot. A committed block moves its
  // sent end and Lblock on a clock later.
  always_comb begin
    slot_wr_en      = '0;
    slot_wr_addr    = mark_block;
    slot_wr_data    = '0;
    lower_wr_en     = 1'b0;
    lower_wr_passes = mark_lo_passes;
    rec_wr_en       = 1'b0;
    rec_wr_addr     = mark_block;
    rec_wr_data     = rec;
    rec_wr_filled   = filled;

    if (prep_have) begin
      slot_wr_addr          = prep_have_k;
      slot_wr_en[role_hi]   = 1'b1;
      slot_wr_en[role_lo]   = 1'b1;
      slot_wr_data[role_hi] = slot_empty(rec.sent_passes, rec.sent_bytes);
      slot_wr_data[role_lo] = slot_empty(rec.passes, '0);
      lower_wr_en           = 1'b1;
      lower_wr_passes       = rec.passes;
    end else if (mark_write) begin
      slot_wr_en[role_trial]   = 1'b1;
      slot_wr_data[role_trial] = mark_slot;
      lower_wr_en              = 1'b1;
    end else if (fill_mark) begin
      slot_wr_addr          = fill_mark_block;
      slot_wr_en[role_hi]   = 1'b1;
      slot_wr_data[role_hi] = fill_slot;
    end

    // A fill mark is written with the record as read, because no other
    // write to the record comes between.
    if (info_valid) begin
      rec_wr_en               = 1'b1;
      rec_wr_addr             = info_k;
      rec_wr_data             = '0;
      rec_wr_data.passes      = info_passes;
      rec_wr_data.zero_planes = info_zero_planes;
      rec_wr_data.base        = info_base;
      rec_wr_data.lblock      = 5'd3;
      rec_wr_filled           = FILLED_NONE;
    end else if (sent_held) begin
      rec_wr_en               = 1'b1;
      rec_wr_addr             = sent_block;
      rec_wr_data             = sent_base;
      rec_wr_data.sent_passes = sent_point.passes;
      rec_wr_data.sent_bytes  = sent_point.length;
      rec_wr_data.lblock      = sent_lblock;
      rec_wr_filled           = sent_rec.filled;
    end else if (prep_have) begin
      rec_wr_en     = 1'b1;
      rec_wr_addr   = prep_have_k;
      rec_wr_filled = FILLED_NONE;
    end else if (bound_mark) begin
      rec_wr_en     = 1'b1;
      rec_wr_addr   = bound_mark_block;
      rec_wr_filled = {2'b11, bound_round};
    end else if (fill_held) begin
      rec_wr_en     = 1'b1;
      rec_wr_addr   = fill_held_block;
      rec_wr_filled = FILLED_STEP2;
    end
  end

endmodule
