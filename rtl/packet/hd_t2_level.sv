// =============================================================================
// hd_t2_level.sv
// One tag-tree level of the header coder pipeline
// =============================================================================

module hd_t2_level
  import hd_pkg::*;
  import hd_t2_pkg::*;
#(
    parameter  int unsigned LEVEL  = 0,
    // nodes of this level, at most one address beyond the last node
    parameter  int unsigned NODES  = 1,
    parameter  int unsigned LEVELS = TREE_LEVELS,
    parameter  bit          TRIAL  = 1'b0
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           flush,
    input  logic                           advance,
    // a clear drops the cached node, whose tile has ended
    input  logic                           clear,
    input  logic                           in_valid,
    input  hd_coder_tree_t                 in,
    // per level: a layout step at the first block of the node, which starts
    // the node afresh, or a trial's marking step there, which starts the
    // node's trial copy
    input  logic           [   LEVELS-1:0] in_fresh,
    output logic                           out_valid,
    output hd_coder_tree_t                 out,
    output logic           [   LEVELS-1:0] out_fresh
);

  localparam logic [ZBP_VALUE_W-1:0] ZBP_THRESHOLD = ZBP_NONE;

  // ---------------------------------------------------------------------------
  // Node word
  // ---------------------------------------------------------------------------

  // The zero bit-plane tree is coded to the end on first inclusion, so its
  // lower bound is zero before the node is known and its value after: only
  // the known flag is stored.
  typedef struct packed {
    logic [ZBP_VALUE_W-1:0]  zbp_value;
    logic                    zbp_known;
    logic [INCL_VALUE_W-1:0] incl_value;
    logic [INCL_VALUE_W-1:0] incl_low;
    logic                    incl_known;
  } node_store_t;

  // A trial never lays out, so its copy holds what marking and coding change.
  // The copy is started from the committed node at the node's first step of
  // each trial, so no trial number is kept with it.
  typedef struct packed {
    logic                    zbp_known;
    logic [INCL_VALUE_W-1:0] incl_value;
    logic [INCL_VALUE_W-1:0] incl_low;
    logic                    incl_known;
  } trial_store_t;

  localparam int unsigned NODE_S_W = $bits(node_store_t);
  localparam int unsigned TRIAL_S_W = $bits(trial_store_t);
  localparam int unsigned WORD_W = TRIAL ? TRIAL_S_W + NODE_S_W : NODE_S_W;

  typedef struct packed {
    trial_store_t trial;
    node_store_t  node;
  } word_t;

  function automatic logic [WORD_W-1:0] pack_word(input word_t w);
    if (TRIAL) return WORD_W'({w.trial, w.node});
    return WORD_W'(w.node);
  endfunction

  function automatic word_t unpack_word(input logic [WORD_W-1:0] bits);
    word_t w;
    w.node = bits[NODE_S_W-1:0];
    if (TRIAL) begin
      w.trial = TRIAL_S_W'(bits >> NODE_S_W);
    end else begin
      w.trial = '0;
    end
    return w;
  endfunction

  function automatic hd_node_t expand(input node_store_t s);
    hd_node_t n;
    n.zbp_value  = s.zbp_value;
    n.zbp_low    = s.zbp_known ? s.zbp_value : '0;
    n.zbp_known  = s.zbp_known;
    n.incl_value = s.incl_value;
    n.incl_low   = s.incl_low;
    n.incl_known = s.incl_known;
    return n;
  endfunction

  // the zero bit-plane lower bound is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic node_store_t narrow(input hd_node_t n);
    node_store_t s;
    s.zbp_value  = n.zbp_value;
    s.zbp_known  = n.zbp_known;
    s.incl_value = n.incl_value;
    s.incl_low   = n.incl_low;
    s.incl_known = n.incl_known;
    return s;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Two one-port banks by address parity
  // ---------------------------------------------------------------------------

  localparam int unsigned BANK_DEPTH = (NODES + 1) / 2;
  localparam int unsigned BANK_W = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;

  logic [1:0]             bank_en;
  logic [1:0]             bank_we;
  logic [1:0][BANK_W-1:0] bank_addr;
  logic [1:0][WORD_W-1:0] bank_wdata;
  logic [1:0][WORD_W-1:0] bank_rdata;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    hd_ram_1p #(
        .WIDTH (WORD_W),
        .DEPTH (BANK_DEPTH),
        .MASKED(1'b0)
    ) u_nodes (
        .clk  (clk),
        .en   (bank_en[b]),
        .we   (bank_we[b]),
        .addr (bank_addr[b]),
        .wdata(bank_wdata[b]),
        .wmask('1),
        .rdata(bank_rdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Stage register
  // ---------------------------------------------------------------------------

  logic                     held_valid;
  hd_coder_tree_t           held;
  logic      [LEVELS-1:0] held_fresh;
  // the held step's node was read from its bank in the clock before
  logic                     held_read;

  logic                     held_walk;
  logic                     in_walk;
  logic                     held_active;
  logic                     in_active;

  // Every step of a walk reads its node, whether it changes it or not, so
  // the nodes of a level are visited in the band's raster order. Opens,
  // closes and trials pass as idle clocks.
  assign held_walk = held.beat.op inside {COP_LAYOUT, COP_MARK, COP_CODE};
  assign in_walk   = in.beat.op inside {COP_LAYOUT, COP_MARK, COP_CODE};

  // the leaf level is on every path
  if (LEVEL == 0) begin : g_leaf
    assign held_active = held_valid && held_walk;
    assign in_active   = in_valid && in_walk;
  end else begin : g_upper
    assign held_active = held_valid && held_walk && (held.top >= LEVEL_W'(LEVEL));
    assign in_active   = in_valid && in_walk && (in.top >= LEVEL_W'(LEVEL));
  end

  // ---------------------------------------------------------------------------
  // Cached node
  // ---------------------------------------------------------------------------

  // The node of the last step that used this level stays in a register until
  // a step of another node comes, and only then is it written back. Upper
  // levels keep it over idle clocks; the leaf level writes it back as soon as
  // the next clock brings no step of it.
  logic                  cur_valid;
  logic [    NODE_W-1:0] cur_addr;
  logic [    WORD_W-1:0] cur_word;

  // A write-back that meets a read of its bank waits one clock here.
  logic                  wb_valid;
  logic [    NODE_W-1:0] wb_addr;
  logic [    WORD_W-1:0] wb_word;

  word_t                 word;
  word_t                 word_new;
  hd_node_t              node;
  hd_node_t              node_new;
  logic                  restart;
  logic                  use_trial;
  logic                  changes;
  hd_coder_tree_t        next;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      held_valid <= 1'b0;
      held       <= '0;
      held_fresh <= '0;
    end else if (advance) begin
      held_valid <= in_valid;
      held       <= in;
      held_fresh <= in_fresh;
    end
  end

  // Word of the held step: from its bank or from the cache
  always_comb begin
    word = unpack_word(held_read ? bank_rdata[held.addr[LEVEL][0]] : cur_word);
    if (held_fresh[LEVEL] && held.layout) begin
      word       = '0;
      word.node  = narrow(NODE_CLEAR);
    end
  end

  // The trial copy is read from the second step of the node in a trial on
  assign restart   = TRIAL && held_fresh[LEVEL] && !held.layout;
  assign use_trial = TRIAL && held.beat.trial && !restart;
  always_comb begin
    node = expand(word.node);
    if (use_trial) begin
      node.zbp_known  = word.trial.zbp_known;
      node.zbp_low    = word.trial.zbp_known ? word.node.zbp_value : '0;
      node.incl_value = word.trial.incl_value;
      node.incl_low   = word.trial.incl_low;
      node.incl_known = word.trial.incl_known;
    end
  end

  // ---------------------------------------------------------------------------
  // Tag-tree step of both trees
  // ---------------------------------------------------------------------------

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
  logic [             6:0] incl_at;
  logic [             7:0] zbp_at;
  logic [ INCL_BITS_W-1:0] incl_mark;
  logic [  ZBP_BITS_W-1:0] zbp_mark;

  localparam logic [INCL_BITS_W-1:0] INCL_TOP = {1'b1, {(INCL_BITS_W - 1) {1'b0}}};
  localparam logic [ZBP_BITS_W-1:0] ZBP_TOP = {1'b1, {(ZBP_BITS_W - 1) {1'b0}}};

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

    // The codes are built from their top bit down, so a level only places
    // its one bit after its zeros and never shifts the code so far.
    incl_at   = 7'(held.incl_len) + 7'(incl_zeros);
    zbp_at    = 8'(held.zbp_len) + 8'(zbp_zeros);
    incl_mark = (incl_one && incl_at < 7'(INCL_BITS_W)) ? INCL_TOP >> incl_at : '0;
    zbp_mark  = (zbp_one && zbp_at < 8'(ZBP_BITS_W)) ? ZBP_TOP >> zbp_at : '0;

    next = held;
    if (held_active && held.code_incl) begin
      next.incl_low  = incl_out;
      next.incl_bits = held.incl_bits | incl_mark;
      next.incl_len  = held.incl_len + 6'(incl_zeros) + 6'(incl_one);
    end
    if (held_active && held.code_zbp) begin
      next.zbp_low  = zbp_out;
      next.zbp_bits = held.zbp_bits | zbp_mark;
      next.zbp_len  = held.zbp_len + 7'(zbp_zeros) + 7'(zbp_one);
    end
  end

  // A trial writes its copy, and starts it even where the step changes
  // nothing; a layout, which a trial never is, and every other step write
  // the committed node.
  assign changes = held.layout || held.mark || held.code_incl || restart;

  always_comb begin
    word_new = word;
    if (changes) begin
      if (TRIAL && held.beat.trial && !held.layout) begin
        word_new.trial.zbp_known  = node_new.zbp_known;
        word_new.trial.incl_value = node_new.incl_value;
        word_new.trial.incl_low   = node_new.incl_low;
        word_new.trial.incl_known = node_new.incl_known;
      end else begin
        word_new.node = narrow(node_new);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reads and write-backs
  // ---------------------------------------------------------------------------

  // The node in hand after this clock
  logic              eff_valid;
  logic [NODE_W-1:0] eff_addr;
  logic [WORD_W-1:0] eff_word;
  logic              in_hit;
  logic              rd_need;
  logic              rd_bank;
  logic              leave;
  logic              leave_bank;
  logic              leave_now;
  logic              wb_now;
  logic              wb_defer;

  assign eff_valid = held_active || cur_valid;
  assign eff_addr  = held_active ? held.addr[LEVEL] : cur_addr;
  assign eff_word  = held_active ? pack_word(word_new) : cur_word;

  assign in_hit    = in_active && eff_valid && (in.addr[LEVEL] == eff_addr);
  assign rd_need   = advance && in_active && !in_hit;
  assign rd_bank   = in.addr[LEVEL][0];

  // The node in hand is written back when a step of another node comes and,
  // at the leaf level, also when no step comes.
  if (LEVEL == 0) begin : g_leave_leaf
    assign leave = advance && eff_valid && !in_hit;
  end else begin : g_leave_upper
    assign leave = advance && eff_valid && rd_need;
  end
  assign leave_bank = eff_addr[0];

  // A read takes its bank first; the waiting write-back goes next, and a new
  // write-back whose bank is taken waits.
  assign wb_now    = advance && wb_valid && !(rd_need && rd_bank == wb_addr[0]);
  assign leave_now = leave && !(rd_need && rd_bank == leave_bank) &&
                     !(wb_now && wb_addr[0] == leave_bank);
  assign wb_defer  = leave && !leave_now;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_en[b]    = 1'b0;
      bank_we[b]    = 1'b0;
      bank_addr[b]  = BANK_W'(in.addr[LEVEL] >> 1);
      bank_wdata[b] = eff_word;
      if (rd_need && rd_bank == 1'(b)) begin
        bank_en[b] = 1'b1;
      end else if (wb_now && wb_addr[0] == 1'(b)) begin
        bank_en[b]    = 1'b1;
        bank_we[b]    = 1'b1;
        bank_addr[b]  = BANK_W'(wb_addr >> 1);
        bank_wdata[b] = wb_word;
      end else if (leave_now && leave_bank == 1'(b)) begin
        bank_en[b]   = 1'b1;
        bank_we[b]   = 1'b1;
        bank_addr[b] = BANK_W'(eff_addr >> 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      held_read <= 1'b0;
      cur_valid <= 1'b0;
      cur_addr  <= '0;
      cur_word  <= '0;
      wb_valid  <= 1'b0;
      wb_addr   <= '0;
      wb_word   <= '0;
    end else if (advance) begin
      held_read <= rd_need;
      if (clear || leave) begin
        cur_valid <= 1'b0;
      end else if (held_active) begin
        cur_valid <= 1'b1;
        cur_addr  <= held.addr[LEVEL];
        cur_word  <= pack_word(word_new);
      end
      if (wb_defer) begin
        wb_valid <= 1'b1;
        wb_addr  <= eff_addr;
        wb_word  <= eff_word;
      end else if (wb_now) begin
        wb_valid <= 1'b0;
      end
    end
  end

  assign out_valid = held_valid;
  assign out       = next;
  assign out_fresh = held_fresh;

endmodule
