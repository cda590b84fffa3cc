// =============================================================================
// hd_rate_slots_chk.sv
// Assertions on the rate stage's stored block state
// =============================================================================

module hd_rate_slots_chk
  import hd_pkg::*;
  import hd_rate_pkg::*;
#(
    parameter int unsigned STORED_LEN_W = 15
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         flush,
    input logic                         prepare,
    input logic           [        2:0] slot_wr_en,
    input logic           [BLOCK_W-1:0] slot_wr_addr,
    input hd_rate_slot_t  [        2:0] slot_wr_data,
    input logic           [        1:0] role_hi,
    input logic           [        1:0] role_lo,
    input logic           [        1:0] role_trial,
    input logic           [ PASS_W-1:0] hi_passes,
    input logic           [ PASS_W-1:0] lo_passes,
    input logic           [ PASS_W-1:0] trial_passes,
    input logic                         rec_wr_en,
    input hd_rate_block_t               rec_wr_data,
    input logic                         rd_en,
    input logic           [BLOCK_W-1:0] rd_addr,
    input logic                         sent_held,
    input logic           [BLOCK_W-1:0] sent_block,
    input logic           [        4:0] rec_writers
);

  function automatic logic fits(input logic [LEN_W-1:0] length);
    return (length >> STORED_LEN_W) == '0;
  endfunction

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  // every stored length keeps all of its bits
  for (genvar s = 0; s < 3; s++) begin : g_slot
    a_slot_length :
    assert property (slot_wr_en[s] |-> fits(
        slot_wr_data[s].length
    ) && fits(
        slot_wr_data[s].open_byte
    ));
  end

  a_sent_bytes :
  assert property (rec_wr_en |-> fits(rec_wr_data.sent_bytes));

  // the record port has one writer a clock, so no record or mark is lost
  a_one_record_writer :
  assert property ($onehot0(rec_writers));

  // a committed record written a clock late is not read in that clock
  a_sent_unread :
  assert property (sent_held |-> !(rd_en && rd_addr == sent_block));

  // ---------------------------------------------------------------------------
  // Slots against three whole slots
  // ---------------------------------------------------------------------------

  // The pass counts read for the three roles equal those of three whole
  // slots written by role, whatever memory holds them. A write in the clock
  // of a read is not seen, as with the memories. Only counts written since
  // the start of the layer are compared, because a block of an earlier tile
  // that the layer does not prepare is never used. A trial slot is read
  // only after the sweep has written it, so it is compared only where it
  // was written after its slot last became the trial slot.
  logic        [PASS_W-1:0]             shadow        [3] [BLOCKS_MAX];
  logic                                 shadow_valid  [3] [BLOCKS_MAX];
  int unsigned                          shadow_turn   [3] [BLOCKS_MAX];
  int unsigned                          trial_turn    [3];
  int unsigned                          turn;
  logic        [       1:0]             role_hi_q;
  logic        [       1:0]             role_lo_q;
  logic                                 checked;
  logic        [       2:0]             expect_valid;
  logic        [       2:0][PASS_W-1:0] expect_passes;
  int unsigned                          expect_turn   [3];
  logic                                 turned;

  assign turned = role_hi != role_hi_q || role_lo != role_lo_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || prepare) begin
      checked   <= 1'b0;
      turn      <= 0;
      role_hi_q <= role_hi;
      role_lo_q <= role_lo;
      for (int s = 0; s < 3; s++) begin
        trial_turn[s] <= 0;
        for (int k = 0; k < int'(BLOCKS_MAX); k++) begin
          shadow_valid[s][k] <= 1'b0;
        end
      end
    end else begin
      checked   <= rd_en;
      role_hi_q <= role_hi;
      role_lo_q <= role_lo;
      if (turned) begin
        turn                   <= turn + 1;
        trial_turn[role_trial] <= turn + 1;
      end
      for (int s = 0; s < 3; s++) begin
        if (rd_en) begin
          expect_valid[s]  <= shadow_valid[s][rd_addr];
          expect_passes[s] <= shadow[s][rd_addr];
          expect_turn[s]   <= shadow_turn[s][rd_addr];
        end
        if (slot_wr_en[s]) begin
          shadow[s][slot_wr_addr]       <= slot_wr_data[s].passes;
          shadow_valid[s][slot_wr_addr] <= 1'b1;
          shadow_turn[s][slot_wr_addr]  <= turned ? turn + 1 : turn;
        end
      end
    end
  end

  a_hi_passes :
  assert property (checked && expect_valid[role_hi] |-> hi_passes == expect_passes[role_hi]);
  a_lo_passes :
  assert property (checked && expect_valid[role_lo] |-> lo_passes == expect_passes[role_lo]);
  a_trial_passes :
  assert property (checked && expect_valid[role_trial] &&
                   expect_turn[role_trial] >= trial_turn[role_trial] |->
                   trial_passes == expect_passes[role_trial]);

endmodule
