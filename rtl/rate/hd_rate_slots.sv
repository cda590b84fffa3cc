// =============================================================================
// hd_rate_slots.sv
// Block records and three contribution slots a block
// =============================================================================

module hd_rate_slots
  import hd_pkg::*;
  import hd_rate_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         flush,
    input  logic           [        1:0] role_hi,
    input  logic           [        1:0] role_lo,
    input  logic           [        1:0] role_trial,
    // block taken by the source
    input  logic                         read,
    input  logic           [BLOCK_W-1:0] read_block,
    output hd_rate_block_t               rec,
    output hd_rate_slot_t                hi_slot,
    output hd_rate_slot_t                lo_slot,
    output hd_rate_slot_t                trial_slot,
    output logic           [FILLED_W-1:0] filled,
    // block records from the loader
    input  logic                         info_valid,
    input  logic           [BLOCK_W-1:0] info_k,
    input  logic           [ PASS_W-1:0] info_passes,
    input  logic           [PLANE_W-1:0] info_zero_planes,
    input  logic           [  CACHE_W:0] info_base,
    // every block's slots set to its committed end
    input  logic                         prepare,
    input  logic           [  BLOCK_W:0] blocks,
    output logic                         prepare_busy,
    // contribution of a marked block, and a committed one
    input  logic                         mark_write,
    input  logic           [BLOCK_W-1:0] mark_block,
    input  hd_rate_slot_t                mark_slot,
    input  logic                         sent_write,
    input  logic           [        4:0] sent_lblock,
    // block moved by a fill step, and its new point
    input  logic                         fill_mark,
    input  logic           [BLOCK_W-1:0] fill_mark_block,
    input  hd_rate_slot_t                fill_slot,
    // block moved by fill step 1, whose move holds if the step's check fits
    input  logic                         bound_mark,
    input  logic           [BLOCK_W-1:0] bound_mark_block,
    input  logic           [ROUND_W-1:0] bound_round
);

  localparam int unsigned SLOTS = 3;
  // a third queue entry leaves fewer clocks lost to queue stalls
  localparam int unsigned WRITE_QUEUE = 3;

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

  typedef struct packed {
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

  function automatic block_store_t narrow_block(input hd_rate_block_t block);
    block_store_t stored;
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

  logic                         rd_en;
  logic           [BLOCK_W-1:0] rd_addr;
  logic                         rec_wr_en;
  logic           [BLOCK_W-1:0] rec_wr_addr;
  hd_rate_block_t               rec_wr_data;
  logic           [  SLOTS-1:0] slot_wr_en;
  logic           [BLOCK_W-1:0] slot_wr_addr;
  hd_rate_slot_t  [  SLOTS-1:0] slot_wr_data;
  hd_rate_slot_t  [  SLOTS-1:0] slot_rd_data;
  logic                         filled_wr_en;
  logic           [BLOCK_W-1:0] filled_wr_addr;
  logic           [FILLED_W-1:0] filled_wr_data;
  logic           [  BLOCK_W:0] prep_k;
  logic                         prep_reading;
  logic                         prep_have;
  logic           [BLOCK_W-1:0] prep_have_k;
  logic           [  SLOTS+1:0] crowded;
  block_store_t                 rec_stored;
  slot_store_t    [  SLOTS-1:0] slot_stored;

  // Records and slots are read as the source takes an operation, and also
  // for the preparation pass.
  assign rd_en   = read || prep_reading;
  assign rd_addr = prep_reading ? prep_k[BLOCK_W-1:0] : read_block;

  // ---------------------------------------------------------------------------
  // Memories
  // ---------------------------------------------------------------------------

  // Along a row of a band, a read and the write-back of the block before it
  // meet different parity banks. Where they meet one bank, across bands or
  // rows, the write waits in its bank's queue, and the next operation waits
  // a clock so that the queue drains.

  hd_ram_banked #(
      .WIDTH($bits(block_store_t)),
      .DEPTH(BLOCKS_MAX),
      .QUEUE(WRITE_QUEUE)
  ) u_records (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rec_stored),
      .wr_en  (rec_wr_en),
      .wr_addr(rec_wr_addr),
      .wr_data(narrow_block(rec_wr_data)),
      .crowded(crowded[SLOTS])
  );

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    hd_ram_banked #(
        .WIDTH($bits(slot_store_t)),
        .DEPTH(BLOCKS_MAX),
        .QUEUE(WRITE_QUEUE)
    ) u_slot (
        .clk    (clk),
        .rst_n  (rst_n),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(slot_stored[s]),
        .wr_en  (slot_wr_en[s]),
        .wr_addr(slot_wr_addr),
        .wr_data(narrow_slot(slot_wr_data[s])),
        .crowded(crowded[s])
    );

    assign slot_rd_data[s] = widen_slot(slot_stored[s]);
  end

  assign rec = widen_block(rec_stored);

  // fill mark of the layer in hand
  hd_ram_banked #(
      .WIDTH(FILLED_W),
      .DEPTH(BLOCKS_MAX),
      .QUEUE(WRITE_QUEUE)
  ) u_filled (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(filled),
      .wr_en  (filled_wr_en),
      .wr_addr(filled_wr_addr),
      .wr_data(filled_wr_data),
      .crowded(crowded[SLOTS+1])
  );

  // the preparation pass clears every block's mark for the new layer
  assign filled_wr_en   = prep_have || fill_mark || bound_mark || info_valid;
  assign filled_wr_addr = prep_have ? prep_have_k : fill_mark ? fill_mark_block :
                          bound_mark ? bound_mark_block : info_k;
  assign filled_wr_data = prep_have ? FILLED_NONE : fill_mark ? FILLED_STEP2 :
                          bound_mark ? {2'b11, bound_round} : FILLED_NONE;

  assign hi_slot        = slot_rd_data[role_hi];
  assign lo_slot        = slot_rd_data[role_lo];
  assign trial_slot     = slot_rd_data[role_trial];

  // ---------------------------------------------------------------------------
  // Preparation between layers
  // ---------------------------------------------------------------------------

  // The source takes no operation while a write queue has one entry left,
  // which costs a clock where blocks of one parity meet it twice.
  assign prepare_busy   = prep_reading || prep_have || (crowded != '0);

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
  // Writes
  // ---------------------------------------------------------------------------

  // A marked block leaves its contribution in the trial slot, and a kept
  // fill trial moves its one block's upper slot. A committed block moves its
  // sent end and Lblock on.
  always_comb begin
    slot_wr_en   = '0;
    slot_wr_addr = mark_block;
    slot_wr_data = '0;
    rec_wr_en    = 1'b0;
    rec_wr_addr  = mark_block;
    rec_wr_data  = rec;

    if (prep_have) begin
      slot_wr_addr          = prep_have_k;
      slot_wr_en[role_hi]   = 1'b1;
      slot_wr_en[role_lo]   = 1'b1;
      slot_wr_data[role_hi] = slot_empty(rec.sent_passes, rec.sent_bytes);
      slot_wr_data[role_lo] = slot_empty(rec.passes, '0);
    end else if (mark_write) begin
      slot_wr_en[role_trial]   = 1'b1;
      slot_wr_data[role_trial] = mark_slot;
    end else if (fill_mark) begin
      slot_wr_addr          = fill_mark_block;
      slot_wr_en[role_hi]   = 1'b1;
      slot_wr_data[role_hi] = fill_slot;
    end

    if (info_valid) begin
      rec_wr_en               = 1'b1;
      rec_wr_addr             = info_k;
      rec_wr_data             = '0;
      rec_wr_data.passes      = info_passes;
      rec_wr_data.zero_planes = info_zero_planes;
      rec_wr_data.base        = info_base;
      rec_wr_data.lblock      = 5'd3;
    end else if (sent_write) begin
      rec_wr_en               = 1'b1;
      rec_wr_data.sent_passes = trial_slot.passes;
      rec_wr_data.sent_bytes  = trial_slot.length;
      rec_wr_data.lblock      = sent_lblock;
    end
  end

endmodule
