// =============================================================================
// hd_t2_level.sv
// One tag-tree level of the header coder pipeline
// =============================================================================

module hd_t2_level
  import hd_pkg::*;
  import hd_t2_pkg::*;
#(
    parameter  int unsigned LEVEL = 0,
    parameter  bit          TRIAL = 1'b0,
    localparam int unsigned TAG_W = TRIAL ? TRIAL_W : 1
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    flush,
    input  logic                                    advance,
    input  logic                                    clearing,
    input  logic           [$clog2(BLOCKS_MAX)-1:0] clear_addr,
    input  logic           [             TAG_W-1:0] trial_number,
    input  logic                                    in_valid,
    input  hd_coder_tree_t                          in,
    output logic                                    out_valid,
    output hd_coder_tree_t                          out
);

  localparam int unsigned DEPTH = level_depth(LEVEL);
  localparam int unsigned RAM_ADDR_W = $clog2(DEPTH);
  localparam logic [ZBP_VALUE_W-1:0] ZBP_THRESHOLD = ZBP_NONE;

  // Committed node word, and with TRIAL a trial copy and its tag
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    hd_node_t         trial;
    hd_node_t         node;
  } node_word_t;

  logic                            rd_en;
  logic           [RAM_ADDR_W-1:0] rd_addr;
  node_word_t                      rd_data;
  logic                            wr_en;
  logic           [RAM_ADDR_W-1:0] wr_addr;
  node_word_t                      wr_data;
  logic                            fwd_valid;
  logic           [RAM_ADDR_W-1:0] fwd_addr;
  node_word_t                      fwd_data;
  logic                            held_valid;
  hd_coder_tree_t                  held;
  node_word_t                      word;
  hd_node_t                        node;
  hd_node_t                        node_new;
  logic                            active;
  logic                            use_trial;
  hd_coder_tree_t                  next;

  // The read of this level is issued as the contribution enters the stage.
  assign rd_en   = advance;
  assign rd_addr = RAM_ADDR_W'(in.addr[LEVEL]);

  hd_ram_2p #(
      .WIDTH($bits(node_word_t)),
      .DEPTH(DEPTH)
  ) u_nodes (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_mask('1)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      held_valid <= 1'b0;
      held       <= '0;
    end else if (advance) begin
      held_valid <= in_valid;
      held       <= in;
    end
  end

  // The previous contribution's write lands in the clock this one is read,
  // and the macro returns the old word, so the written word is forwarded.
  assign word = (fwd_valid && fwd_addr == RAM_ADDR_W'(held.addr[LEVEL])) ? fwd_data : rd_data;
  // the leaf level is on every path
  if (LEVEL == 0) begin : g_leaf
    assign active = held_valid;
  end else begin : g_upper
    assign active = held_valid && (held.top >= LEVEL_W'(LEVEL));
  end
  assign use_trial = TRIAL && held.beat.trial && (word.tag == trial_number);
  assign node = use_trial ? word.trial : word.node;

  // tag-tree step of both trees
  logic [INCL_VALUE_W-1:0] incl_threshold;
  logic [INCL_VALUE_W-1:0] incl_low;
  logic [INCL_VALUE_W-1:0] incl_stop;
  logic [INCL_VALUE_W-1:0] incl_out;
  logic                    incl_one;
  logic [INCL_VALUE_W-1:0] incl_zeros;
  logic [ ZBP_VALUE_W-1:0] zbp_low;
  logic [ ZBP_VALUE_W-1:0] zbp_stop;
  logic [ ZBP_VALUE_W-1:0] zbp_out;
  logic                    zbp_one;
  logic [ ZBP_VALUE_W-1:0] zbp_zeros;

  always_comb begin
    incl_threshold = INCL_VALUE_W'(held.beat.layer) + 1'b1;
    incl_low   = (held.incl_low > node.incl_low) ? held.incl_low : node.incl_low;
    incl_stop  = (node.incl_value < incl_threshold) ? node.incl_value : incl_threshold;
    incl_out   = (incl_stop > incl_low) ? incl_stop : incl_low;
    incl_one   = (incl_out < incl_threshold) && !node.incl_known;
    incl_zeros = incl_out - incl_low;

    zbp_low    = (held.zbp_low > node.zbp_low) ? held.zbp_low : node.zbp_low;
    zbp_stop   = (node.zbp_value < ZBP_THRESHOLD) ? node.zbp_value : ZBP_THRESHOLD;
    zbp_out    = (zbp_stop > zbp_low) ? zbp_stop : zbp_low;
    zbp_one    = (zbp_out < ZBP_THRESHOLD) && !node.zbp_known;
    zbp_zeros  = zbp_out - zbp_low;

    node_new   = node;
    if (held.layout && node.zbp_value > held.beat.zero_planes) begin
      node_new.zbp_value = held.beat.zero_planes;
    end
    if (held.mark && node.incl_value > held.beat.layer) begin
      node_new.incl_value = held.beat.layer;
    end
    if (held.code_incl) begin
      node_new.incl_low   = incl_out;
      node_new.incl_known = node.incl_known || incl_one;
    end
    if (held.code_zbp) begin
      node_new.zbp_low   = zbp_out;
      node_new.zbp_known = node.zbp_known || zbp_one;
    end

    next = held;
    if (active && held.code_incl) begin
      next.incl_low = incl_out;
      next.incl_bits = (held.incl_bits << (incl_zeros + INCL_VALUE_W'(incl_one))) |
                       INCL_BITS_W'(incl_one);
      next.incl_len = held.incl_len + 6'(incl_zeros) + 6'(incl_one);
    end
    if (active && held.code_zbp) begin
      next.zbp_low = zbp_out;
      next.zbp_bits = (held.zbp_bits << (zbp_zeros + ZBP_VALUE_W'(zbp_one))) | ZBP_BITS_W'(zbp_one);
      next.zbp_len = held.zbp_len + 7'(zbp_zeros) + 7'(zbp_one);
    end
  end

  always_comb begin
    wr_en   = 1'b0;
    wr_addr = RAM_ADDR_W'(held.addr[LEVEL]);
    wr_data = word;
    if (clearing) begin
      wr_en        = {1'b0, clear_addr} < ($clog2(BLOCKS_MAX) + 1)'(DEPTH);
      wr_addr      = RAM_ADDR_W'(clear_addr);
      wr_data      = '0;
      wr_data.node = NODE_CLEAR;
    end else if (advance && active && (held.layout || held.mark || held.code_incl)) begin
      wr_en = 1'b1;
      if (TRIAL && held.beat.trial) begin
        wr_data.tag   = trial_number;
        wr_data.trial = node_new;
      end else begin
        wr_data.node = node_new;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || clearing) begin
      fwd_valid <= 1'b0;
      fwd_addr  <= '0;
      fwd_data  <= '0;
    end else if (wr_en) begin
      fwd_valid <= 1'b1;
      fwd_addr  <= wr_addr;
      fwd_data  <= wr_data;
    end
  end

  assign out_valid = held_valid;
  assign out       = next;

endmodule
