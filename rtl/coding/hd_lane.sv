// =============================================================================
// hd_lane.sv
// One block-coding lane: bit-plane coder, MQ, hull, writer
// =============================================================================

module hd_lane
  import hd_pkg::*;
  import hd_mq_pkg::*;
#(
    parameter int unsigned CB_MAX_LOG2 = CB_MAX_LOG2_DEF,
    // The port B arbiter attaches the write ID from the client index
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned LANE_ID     = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    hd_lane_if.lane     ctl,
    hd_axi_wr_if.client axi
);

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------

  hd_sym_if symbols ();

  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [3:0]         seq;
    logic [BLOCK_W-1:0] index;
  } owner_t;

  typedef struct packed {
    logic [PASS_W-1:0] passes;
    logic [LEN_W-1:0]  length;
    logic              overflow;
  } totals_t;

  localparam int unsigned BLOCKS = 2;
  localparam int unsigned BLOCK_COUNT_W = $clog2(BLOCKS + 1);

  logic                               start_take;
  logic                               block_start;
  logic                               hull_ready;
  logic                               writer_ready;
  logic                               owner_ready;
  logic                               owner_valid;
  owner_t                             owner_in;
  owner_t                             owner_head;
  logic                               totals_push;
  totals_t                            totals_in;
  totals_t                            totals_head;
  logic                               done_take;
  logic           [BLOCK_COUNT_W-1:0] written_count;
  /* verilator lint_off UNUSEDSIGNAL */
  // queue state that only the bound checker reads
  logic           [BLOCK_COUNT_W-1:0] owner_count;
  logic           [BLOCK_COUNT_W-1:0] totals_count;
  logic                               totals_room;
  logic                               totals_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [      BLOCK_W-1:0] blk_index;
  logic signed    [       LOGW_W-1:0] blk_log_weight;
  logic           [             23:0] blk_code_area;
  logic                               blk_pterm;
  logic                               bpc_start_ready;

  logic                               dist_valid;
  logic                               dist_ready;
  hd_dist_t                           dist_data;
  logic                               zero_planes_valid;
  logic           [      PLANE_W-1:0] zero_planes;

  logic                               code_valid;
  logic                               code_ready;
  hd_mq_byte_t                        code_data;
  logic                               len_valid;
  logic                               len_ready;
  hd_mq_len_t                         len_data;

  logic                               table_valid;
  logic                               table_ready;
  hd_table_line_t                     table_line;
  logic           [       PASS_W-1:0] passes;
  logic           [        LEN_W-1:0] length;
  logic                               overflow;
  logic                               written;

  // ---------------------------------------------------------------------------
  // Block ownership
  // ---------------------------------------------------------------------------

  // A block owns the lane from its start to its completion handshake. The
  // next block starts once the hull has closed the previous one, so the MQ
  // coder and the hull never hold two blocks, while the previous table and
  // its write responses may still be outstanding.
  assign ctl.start_ready = bpc_start_ready && hull_ready && writer_ready && owner_ready &&
      !block_start && !flush;
  assign start_take = ctl.start_valid && ctl.start_ready;
  assign done_take = ctl.done_valid && ctl.done_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      block_start   <= 1'b0;
      written_count <= '0;
    end else begin
      block_start   <= start_take;
      written_count <= written_count + BLOCK_COUNT_W'(written) - BLOCK_COUNT_W'(done_take);
    end
  end

  always_ff @(posedge clk) begin
    if (start_take) begin
      blk_index      <= ctl.blk.index;
      blk_log_weight <= ctl.blk.log_weight;
      blk_code_area  <= ctl.blk.code_area;
      blk_pterm      <= ctl.blk.style[STYLE_PTERM];
    end
  end

  assign owner_in.slot  = ctl.blk.slot;
  assign owner_in.seq   = ctl.blk.seq;
  assign owner_in.index = ctl.blk.index;

  hd_fifo #(
      .WIDTH($bits(owner_t)),
      .DEPTH(BLOCKS)
  ) u_owners (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (start_take),
      .in_ready (owner_ready),
      .in_data  (owner_in),
      .out_valid(owner_valid),
      .out_ready(done_take),
      .out_data (owner_head),
      .count    (owner_count)
  );

  // Totals leave the hull with the last line of their table
  assign totals_push        = table_valid && table_ready && table_line.last;
  assign totals_in.passes   = passes;
  assign totals_in.length   = length;
  assign totals_in.overflow = overflow;

  hd_fifo #(
      .WIDTH($bits(totals_t)),
      .DEPTH(BLOCKS)
  ) u_totals (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (totals_push),
      .in_ready (totals_room),
      .in_data  (totals_in),
      .out_valid(totals_valid),
      .out_ready(done_take),
      .out_data (totals_head),
      .count    (totals_count)
  );

  assign ctl.busy               = owner_valid;
  assign ctl.done_valid         = (written_count != '0);
  assign ctl.done.slot          = owner_head.slot;
  assign ctl.done.seq           = owner_head.seq;
  assign ctl.done.index         = owner_head.index;
  assign ctl.done.passes        = totals_head.passes;
  assign ctl.done.length        = totals_head.length;
  assign ctl.done.area_overflow = totals_head.overflow;

  // ---------------------------------------------------------------------------
  // Coding pipeline
  // ---------------------------------------------------------------------------

  hd_bpc #(
      .CB_MAX_LOG2(CB_MAX_LOG2)
  ) u_bpc (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .idle(ctl.idle),
      .fill_valid(ctl.fill_valid),
      .fill_addr(ctl.fill_addr),
      .fill_data(ctl.fill_data),
      .start_valid      (ctl.start_valid && hull_ready && writer_ready && owner_ready &&
                         !block_start && !flush),
      .start_ready(bpc_start_ready),
      .blk(ctl.blk),
      .sym(symbols),
      .dist_valid(dist_valid),
      .dist_ready(dist_ready),
      .dist_data(dist_data),
      .zero_planes_valid(zero_planes_valid),
      .zero_planes(zero_planes)
  );

  hd_mq u_mq (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .code_area (LEN_W'(blk_code_area)),
      .pterm     (blk_pterm),
      .sym       (symbols),
      .mq_active (ctl.mq_active),
      .byte_valid(code_valid),
      .byte_ready(code_ready),
      .byte_data (code_data),
      .len_valid (len_valid),
      .len_ready (len_ready),
      .len_data  (len_data)
  );

  hd_rdhull u_rdhull (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .ready            (hull_ready),
      .start            (block_start),
      .index            (blk_index),
      .log_weight       (blk_log_weight),
      .zero_planes_valid(zero_planes_valid),
      .zero_planes      (zero_planes),
      .dist_valid       (dist_valid),
      .dist_ready       (dist_ready),
      .dist_data        (dist_data),
      .len_valid        (len_valid),
      .len_ready        (len_ready),
      .len              (len_data),
      .table_valid      (table_valid),
      .table_ready      (table_ready),
      .table_line       (table_line),
      .passes           (passes),
      .length           (length),
      .overflow         (overflow)
  );

  // ---------------------------------------------------------------------------
  // Port B writer
  // ---------------------------------------------------------------------------

  hd_lane_wr u_wr (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .ready      (writer_ready),
      .start      (start_take),
      .code_addr  (ctl.blk.code_addr),
      .table_addr (ctl.blk.table_addr),
      .code_valid (code_valid),
      .code_ready (code_ready),
      .code_data  (code_data),
      .table_valid(table_valid),
      .table_ready(table_ready),
      .table_data (table_line),
      .done       (written),
      .axi        (axi)
  );

endmodule
