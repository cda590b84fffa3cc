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
    input logic           [        2:0] slot_wr_en,
    input hd_rate_slot_t  [        2:0] slot_wr_data,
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

endmodule
