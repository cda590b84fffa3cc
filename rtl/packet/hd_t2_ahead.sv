// =============================================================================
// hd_t2_ahead.sv
// Read-ahead of block state and pass tables
// =============================================================================

module hd_t2_ahead
  import hd_pkg::*;
  import hd_t2_pkg::*;
#(
    parameter int unsigned ITEMS = 16
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              flush,
    input  logic                [        1:0] mode,
    input  logic                              every,
    input  logic                [ ADDR_W-1:0] table_base,
    input  logic                [       23:0] table_stride,
    input  logic                [ ADDR_W-1:0] code_base,
    input  logic                [       23:0] code_stride,
           hd_t2_walk_if.source               walk,
    output logic                              blk_rd_en,
    output logic                [BLOCK_W-1:0] blk_rd_addr,
    input  hd_blk_state_t                     blk_rd_data,
    output logic                [BLOCK_W-1:0] fill_block,
    output logic                              fill_take,
    input  logic                              fill_hit,
    input  logic                [ PASS_W-1:0] fill_passes,
    input  logic                [  LEN_W-1:0] fill_bytes,
    output logic                              req_valid,
    input  logic                              req_ready,
    output logic                [ ADDR_W-1:0] req_addr,
    output logic                [  LEN_W-1:0] req_bytes,
    output logic                              item_valid,
    input  logic                              item_ready,
    output hd_t2_item_t                       item,
    output logic                              busy
);

  localparam logic [1:0] MODE_INCL = 2'd1;
  localparam logic [1:0] MODE_HDR = 2'd2;
  localparam logic [1:0] MODE_BODY = 2'd3;

  // ---------------------------------------------------------------------------
  // Walk intake and block state read
  // ---------------------------------------------------------------------------

  logic        s1_valid;
  hd_t2_item_t s1;
  logic        s1_go;
  logic        s2_valid;
  hd_t2_item_t s2;
  logic        s2_go;
  logic        fill_quiet;
  logic        accept;
  logic        queue_ready;

  assign s1_go       = s1_valid && (!s2_valid || s2_go) && !((mode == MODE_INCL) && fill_quiet);
  assign walk.ready  = !s1_valid || s1_go;
  assign accept      = walk.valid && walk.ready;
  assign blk_rd_en   = accept;
  assign blk_rd_addr = walk.block;

  // a band step carries its shape in the block fields
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid <= 1'b0;
      s1       <= '0;
    end else begin
      if (accept) begin
        s1_valid <= 1'b1;
        s1       <= '0;
        s1.band  <= walk.op == COP_BAND;
        s1.block <= (walk.op == COP_BAND) ? walk.base : walk.block;
        s1.x     <= (walk.op == COP_BAND) ? walk.width : walk.x;
        s1.y     <= (walk.op == COP_BAND) ? walk.height : walk.y;
      end else if (s1_go) begin
        s1_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fill record and slot addresses
  // ---------------------------------------------------------------------------

  logic [ADDR_W-1:0] s2_table;
  logic [ADDR_W-1:0] s2_code;

  // The record head moves one clock after a take, so the lookup that
  // follows a take waits one clock.
  assign fill_block = s1.block;
  assign fill_take  = s1_go && (mode == MODE_INCL) && !s1.band && fill_hit;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s2_valid   <= 1'b0;
      s2         <= '0;
      s2_table   <= '0;
      s2_code    <= '0;
      fill_quiet <= 1'b0;
    end else begin
      fill_quiet <= fill_take;
      if (s1_go) begin
        s2_valid <= 1'b1;
        s2       <= s1;
        s2.blk   <= blk_rd_data;
        if (mode == MODE_INCL) begin
          s2.blk.filled <= fill_take;
          if (fill_take) begin
            s2.blk.new_passes <= fill_passes;
            s2.blk.new_length <= fill_bytes;
          end
        end
        s2_table <= table_base + ADDR_W'(s1.block) * ADDR_W'(table_stride);
        s2_code  <= code_base + ADDR_W'(s1.block) * ADDR_W'(code_stride);
      end else if (s2_go) begin
        s2_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read request
  // ---------------------------------------------------------------------------

  logic s2_read;
  logic now;
  logic every_step;

  assign now        = s2.blk.new_passes > s2.blk.done_passes;
  assign every_step = every || (s2.blk.passes == s2.blk.done_passes);

  always_comb begin
    s2_read   = 1'b0;
    req_addr  = s2_table + ADDR_W'(16) + (ADDR_W'(s2.blk.done_passes) << 3);
    req_bytes = LEN_W'(s2.blk.new_passes - s2.blk.done_passes) << 3;
    case (mode)
      MODE_INCL: begin
        s2_read   = !s2.blk.filled && !every_step;
        req_bytes = LEN_W'(s2.blk.passes - s2.blk.done_passes) << 3;
      end
      MODE_HDR: s2_read = now;
      MODE_BODY: begin
        s2_read   = now && (s2.blk.new_length != s2.blk.done_length);
        req_addr  = s2_code + ADDR_W'(s2.blk.done_length);
        req_bytes = s2.blk.new_length - s2.blk.done_length;
      end
      default:  ;
    endcase
    if (s2.band) begin
      s2_read = 1'b0;
    end
  end

  assign req_valid = s2_valid && s2_read && queue_ready;
  assign s2_go     = s2_valid && queue_ready && (!s2_read || req_ready);

  // ---------------------------------------------------------------------------
  // Steps waiting for their pass entries
  // ---------------------------------------------------------------------------

  hd_t2_item_t queue_in;
  logic [$clog2(ITEMS+1)-1:0] queued;

  always_comb begin
    queue_in      = s2;
    queue_in.read = s2_read;
  end

  hd_fifo #(
      .WIDTH($bits(hd_t2_item_t)),
      .DEPTH(ITEMS)
  ) u_items (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (s2_go),
      .in_ready (queue_ready),
      .in_data  (queue_in),
      .out_valid(item_valid),
      .out_ready(item_ready),
      .out_data (item),
      .count    (queued)
  );

  assign busy = s1_valid || s2_valid || (queued != '0);

endmodule
