// =============================================================================
// hd_t2_chk.sv
// Assertions on the packet stage
// =============================================================================

module hd_t2_chk
  import hd_pkg::*;
  import hd_t2_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               flush,
    input logic                               arvalid,
    input logic                               arready,
    input logic        [    ADDR_W-1:0]       araddr,
    input logic        [           7:0]       arlen,
    input logic                               rvalid,
    input logic                               rready,
    input logic                               beats_ready,
    input logic                               pkt_valid,
    input logic                               pkt_ready,
    input logic        [AXI_DATA_W-1:0]       pkt_data,
    input logic        [           4:0]       pkt_count,
    input logic                               start,
    input hd_token_t                          job_tok,
    input hd_token_t                          alloc_tok,
    input logic                               alloc_valid,
    input logic                               alloc_ready,
    input logic                               finishing,
    input logic                               engine_busy,
    input logic        [LAYERS_MAX-1:0]       every_pass,
    input logic        [LAYERS_MAX-1:0][SLOPE_W:0] threshold,
    input logic        [    PART_W-1:0]       dry_parts,
    input logic        [ PARTS_MAX-1:0][31:0] dry_bytes,
    input logic        [    PART_W-1:0]       real_parts,
    input logic        [ PARTS_MAX-1:0][31:0] real_bytes,
    input logic                               fill_valid,
    input logic                               fill_ready,
    input logic        [           3:0]       fill_layer,
    input logic                               fill_left,
    input logic                               fill_overrun,
    input logic                               step_valid,
    input logic                               step_turn,
    input logic                               item_valid,
    input logic                               item_ready,
    input hd_t2_entry_t                       item,
    input logic                               load_valid,
    input logic        [    PASS_W-1:0]       load_passes,
    input logic        [           31:0]       load_length,
    input logic        [          23:0]       table_stride,
    input logic                               queue_push,
    input hd_t2_state_t                       queue_state,
    input logic                               coder_take,
    input hd_coder_op_e                       coder_op,
    input logic        [          15:0]       coder_packet
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  // read channels
  a_ar_hold :
  assert property (arvalid && !arready |=> arvalid && $stable(araddr) && $stable(arlen));
  a_ar_len :
  assert property (arvalid |-> arlen < 8'(AXI_LEN_MAX));
  a_ar_page :
  assert property (arvalid |-> (13'(araddr[11:0]) + ((13'(arlen) + 13'd1) << 4)) <= 13'd4096);
  a_r_taken :
  assert property (rvalid |-> rready && beats_ready);

  // packet stream
  a_pkt_hold :
  assert property (pkt_valid && !pkt_ready |=> pkt_valid && $stable(
      pkt_data
  ) && $stable(
      pkt_count
  ));
  a_alloc_hold :
  assert property (alloc_valid && !alloc_ready |=> alloc_valid);

  // the allocation taken belongs to the job taken
  a_tok :
  assert property (start |-> job_tok == alloc_tok);

  // the read-ahead queue keeps block state at the block memory's widths
  a_queue_state_fits :
  assert property (queue_push |-> state_widen(state_narrow(queue_state)) == queue_state);

  // The header coder numbers the packets of its SOP markers by their opens
  // since its last clear, which must be the engine's packet count.
  logic [15:0] opens;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      opens <= '0;
    end else if (coder_take && coder_op == COP_CLEAR) begin
      opens <= '0;
    end else if (coder_take && coder_op == COP_OPEN) begin
      opens <= opens + 1'b1;
    end
  end

  a_packet_number :
  assert property (coder_take && coder_op == COP_OPEN |-> coder_packet == opens);

  // the engine reads the held allocation through its run
  a_alloc_stable :
  assert property (engine_busy |=> $stable(every_pass) && $stable(threshold));

  // A block's passes fit its pass table. A longer table overwrites the
  // summary and first entries of the next block, and the two stages then
  // disagree on its truncation points.
  a_table_room :
  assert property (load_valid |-> (24'(load_passes) << 3) + 24'd16 <= table_stride);

  // The block state keeps lengths in 15 bits, which holds the largest
  // code-byte area.
  a_length_stored :
  assert property (load_valid |-> (load_length >> STATE_LEN_W) == '0);

  // Real tile-parts have exactly the sizes of the dry run.
  a_dry_sizes :
  assert property (finishing |-> real_parts == dry_parts && real_bytes == dry_bytes);

  // fill records
  a_fill_hold :
  assert property (fill_valid && !fill_ready |=> fill_valid && $stable(fill_layer));
  a_fill_before_alloc :
  assert property (fill_valid |-> !(alloc_valid && alloc_ready));
  a_fill_room :
  assert property (!fill_overrun);

  // Every record is met by the marking walk of its layer, which fails when
  // a record is out of the layer's packet order.
  a_fill_applied :
  assert property (finishing |-> !fill_left);

  // block steps, which never meet an open, close or clear of the engine
  a_item_hold :
  assert property (item_valid && !item_ready |=> item_valid && $stable(item));
  a_step_turn :
  assert property (step_valid |-> step_turn);

  // after a clock of reset, no request or ready is raised
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> !arvalid && !rready && !pkt_valid);

endmodule
