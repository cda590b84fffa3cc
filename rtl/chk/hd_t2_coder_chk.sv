// =============================================================================
// hd_t2_coder_chk.sv
// Assertions on the packet header coder
// =============================================================================

module hd_t2_coder_chk
  import hd_pkg::*;
  import hd_t2_pkg::*;
#(
    parameter bit          PAYLOAD_RAM = 1'b0,
    parameter int unsigned PAYLOAD_W   = 1
) (

    input logic                          clk,
    input logic                          rst_n,
    input logic                          flush,
    input logic                          in_valid,
    input logic                          in_ready,
    input hd_coder_op_e                  in_op,
    input logic                          in_first,
    input logic         [    PASS_W-1:0] in_new_passes,
    input logic         [           4:0] in_lblock,
    input logic         [           4:0] in_lblock_need,
    input logic         [     SEG_W-1:0] in_seg_count,
    input logic         [ SEGS_BEAT-1:0][LEN_W-1:0] in_seg_length,
    input logic         [   LEVEL_W-1:0] band_top,
    input logic         [TREE_LEVELS-1:0][NODE_W-1:0] addr_next,
    input logic                          tree_busy,
    input logic                          out_valid,
    input logic                          out_ready,
    input logic         [AXI_DATA_W-1:0] out_data,
    input logic         [           4:0] out_count,
    input logic                          idle,
    input logic                          advance,
    input logic                          leaf_valid,
    input logic         [ PAYLOAD_W-1:0] ring_in,
    input logic         [ PAYLOAD_W-1:0] leaf_payload
);

  // narrow level-base factors against the full ones, every leaf base
  initial begin
    for (int level = 0; level < int'(TREE_LEVELS); level++) begin
      for (longint base = 0; base < longint'(BLOCKS_MAX); base++) begin
        a_base_factor :
        assert (((base * longint'(base_factor(level))) >> base_shift(level)) ==
                ((base * longint'(node_factor(level))) >> NODE_SHIFT))
        else $error("level %0d base %0d: narrow node base differs", level, base);
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------

  a_in_hold :
  assert property (in_valid && !in_ready |=> in_valid && $stable(in_op));

  a_out_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ) && $stable(
      out_count
  ));

  a_out_count :
  assert property (out_valid |-> out_count != '0 && out_count <= 5'd16);

  // a clear or a new trial never meets a tree operation in flight
  a_clear_alone :
  assert property (in_valid && in_ready && in_op == COP_CLEAR |-> !tree_busy);
  a_trial_drained :
  assert property (in_valid && in_ready && in_op == COP_TRIAL |-> !tree_busy);

  a_idle_quiet :
  assert property (idle |-> !out_valid);

  // ---------------------------------------------------------------------------
  // Narrowed fields
  // ---------------------------------------------------------------------------

  // The coder keeps SEG_LEN_W bits of a segment length and assumes Lblock
  // at most LBLOCK_MAX, which sizes its segment fields.
  logic code_first;
  logic segments_fit;

  assign code_first = in_valid && in_ready && in_op == COP_CODE && in_first;

  always_comb begin
    segments_fit = 1'b1;
    for (int i = 0; i < int'(SEGS_BEAT); i++) begin
      if (32'(i) < 32'(in_seg_count) && (in_seg_length[i] >> SEG_LEN_W) != '0) begin
        segments_fit = 1'b0;
      end
    end
  end

  a_seg_length_fits :
  assert property (in_valid && in_ready && in_op == COP_CODE &&
                   (!in_first || in_new_passes != '0) |-> segments_fit);
  // A walk step's nodes up to the band's top lie below each level's node
  // count, so the tree keeps only those address bits.
  logic addr_fit;

  always_comb begin
    addr_fit = 1'b1;
    for (int k = 0; k < int'(TREE_LEVELS); k++) begin
      if (k <= int'(band_top) && 32'(addr_next[k]) >= level_nodes(k)) begin
        addr_fit = 1'b0;
      end
    end
  end

  a_addr_range :
  assert property (in_valid && in_ready && in_op inside {COP_LAYOUT, COP_MARK, COP_CODE} |->
                   addr_fit);

  // A beat's payload read from the ring at the leaf level is the one
  // written as the beat entered, TREE_LEVELS + 1 advances before.
  if (PAYLOAD_RAM) begin : g_ring
    logic [TREE_LEVELS:0][PAYLOAD_W-1:0] shadow;

    always_ff @(posedge clk) begin
      if (advance) begin
        shadow <= {shadow[TREE_LEVELS-1:0], ring_in};
      end
    end

    a_payload_ring :
    assert property (leaf_valid |-> leaf_payload == shadow[TREE_LEVELS]);
  end

  a_lblock_fits :
  assert property (code_first |-> in_lblock <= 5'(LBLOCK_MAX));
  a_lblock_need_fits :
  assert property (code_first && in_new_passes != '0 |-> in_lblock_need <= 5'(LBLOCK_MAX));

  // Every layout step of a tile comes before its first marking or coding
  // step, because a layout step at a node's first block starts the node
  // afresh.
  logic coded;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      coded <= 1'b0;
    end else if (in_valid && in_ready) begin
      if (in_op == COP_CLEAR) begin
        coded <= 1'b0;
      end else if (in_op inside {COP_MARK, COP_CODE}) begin
        coded <= 1'b1;
      end
    end
  end

  a_layout_first :
  assert property (in_valid && in_ready && in_op == COP_LAYOUT |-> !coded);

  // ---------------------------------------------------------------------------
  // Stuffing over the header byte stream
  // ---------------------------------------------------------------------------

  // Bytes after 0xFF carry a zero in their top bit. An SOP beat is taken as
  // a whole, because its Nsop field may hold any value, and the second byte
  // of EPH is skipped by its value.
  logic       last_ff;
  logic       sop_beat;
  logic       beat_ok;
  logic       beat_last_ff;
  logic [7:0] previous;

  assign sop_beat = out_count == 5'd6 && out_data[15:0] == 16'h91ff;

  always_comb begin
    beat_ok  = 1'b1;
    previous = last_ff ? 8'hff : 8'h00;
    for (int i = 0; i < 16; i++) begin
      if (i < int'(out_count)) begin
        if (previous == 8'hff && out_data[8*i+:8] > 8'h8f && out_data[8*i+:8] != 8'h92) begin
          beat_ok = 1'b0;
        end
        previous = out_data[8*i+:8];
      end
    end
    beat_last_ff = previous == 8'hff;
    if (sop_beat) begin
      beat_ok      = 1'b1;
      beat_last_ff = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      last_ff <= 1'b0;
    end else if (out_valid && out_ready) begin
      last_ff <= beat_last_ff;
    end
  end

  a_stuffing :
  assert property (out_valid |-> beat_ok);

endmodule

// =============================================================================
// hd_t2_level_chk
// Assertions on one tag-tree level: node range, bank ports, narrowed word
// =============================================================================

module hd_t2_level_chk
  import hd_pkg::*;
  import hd_t2_pkg::*;
#(
    parameter int unsigned LEVEL = 0,
    parameter int unsigned NODES = 1,
    parameter bit          TRIAL = 1'b0
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           flush,
    input logic                           advance,
    input logic                           held_valid,
    input hd_coder_op_e                   held_op,
    input logic                           held_trial,
    input logic                           held_restart,
    input logic                           held_active,
    input logic         [     NODE_W-1:0] held_addr,
    input logic                           held_code_zbp,
    input logic         [ZBP_VALUE_W-1:0] zbp_value,
    input logic         [ZBP_VALUE_W-1:0] zbp_out,
    input logic                           rd_need,
    input logic         [     NODE_W-1:0] rd_addr,
    input logic                           wb_valid,
    input logic                           wb_now,
    input logic                           wb_defer,
    input logic         [     NODE_W-1:0] wb_addr
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  // the band's nodes of this level lie inside its memory
  a_node_range :
  assert property (held_active |-> 32'(held_addr) < NODES);

  // A write-back that waits is written in the next clock, before another
  // one waits and before its node is read again. The leaf level never waits.
  a_wait_one :
  assert property (wb_defer |-> !wb_valid || wb_now);
  a_wait_unread :
  assert property (wb_valid && rd_need |-> rd_addr != wb_addr);
  a_leaf_no_wait :
  assert property (LEVEL != 0 || !wb_defer);

  // The zero bit-plane tree is laid out before any coding, so a coded node
  // has a value and ends known at it: its lower bound need not be stored.
  a_zbp_laid_out :
  assert property (held_active && held_code_zbp |-> zbp_value != ZBP_NONE && zbp_out == zbp_value);

  // A trial keeps no number in the node words, so every trial step of a
  // node must follow the step that started the node's trial copy in the
  // same trial. The trials are counted here as they pass the level.
  if (TRIAL) begin : g_trial

    int unsigned trial_count;
    int unsigned started     [NODES];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        trial_count <= 1;
        for (int i = 0; i < int'(NODES); i++) begin
          started[i] <= 0;
        end
      end else if (flush) begin
        trial_count <= trial_count + 1;
      end else if (advance && held_valid) begin
        if (held_op == COP_TRIAL) begin
          trial_count <= trial_count + 1;
        end else if (held_active && held_trial && held_restart) begin
          started[held_addr] <= trial_count;
        end
      end
    end

    a_trial_started :
    assert property (advance && held_active && held_trial && !held_restart |->
                     started[held_addr] == trial_count);

  end

endmodule

bind hd_t2_level hd_t2_level_chk #(
    .LEVEL(LEVEL),
    .NODES(NODES),
    .TRIAL(TRIAL)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .advance      (advance),
    .held_valid   (held_valid),
    .held_op      (held.beat.op),
    .held_trial   (held.beat.trial),
    .held_restart (held_fresh[LEVEL] && !held.layout),
    .held_active  (held_active),
    .held_addr    (held.addr[LEVEL]),
    .held_code_zbp(held.code_zbp),
    .zbp_value    (node.zbp_value),
    .zbp_out      (zbp_out),
    .rd_need      (rd_need),
    .rd_addr      (in.addr[LEVEL]),
    .wb_valid     (wb_valid),
    .wb_now       (wb_now),
    .wb_defer     (wb_defer),
    .wb_addr      (wb_addr)
);
