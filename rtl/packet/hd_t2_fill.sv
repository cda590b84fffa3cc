// =============================================================================
// hd_t2_fill.sv
// Fill records of the rate stage, one queue a layer
// =============================================================================

module hd_t2_fill
  import hd_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               flush,
    // records of the next tile
    input  logic               accept,
    input  logic               clear,
    input  logic               rec_valid,
    output logic               rec_ready,
    input  logic [        3:0] rec_layer,
    input  logic [BLOCK_W-1:0] rec_block,
    input  logic [ PASS_W-1:0] rec_passes,
    input  logic [  LEN_W-1:0] rec_bytes,
    // lookup by the marking walk
    input  logic               rewind,
    input  logic [        3:0] layer,
    input  logic [BLOCK_W-1:0] block,
    input  logic               take,
    output logic               hit,
    output logic [ PASS_W-1:0] passes,
    output logic [  LEN_W-1:0] bytes,
    output logic               left,
    output logic               overrun
);

  localparam int unsigned RECORDS = BLOCKS_MAX;
  localparam int unsigned INDEX_W = $clog2(RECORDS) + 1;

  typedef struct packed {
    logic [3:0]         layer;
    logic [BLOCK_W-1:0] block;
    logic [PASS_W-1:0]  passes;
    logic [LEN_W-1:0]   bytes;
  } record_t;

  logic    [   INDEX_W-1:0]              count;
  logic    [LAYERS_MAX-1:0][INDEX_W-1:0] first;
  logic    [LAYERS_MAX-1:0][INDEX_W-1:0] next;
  logic                                  write;
  logic                                  head_valid;
  record_t                               head;

  assign rec_ready = accept;
  assign write     = rec_valid && rec_ready && (count < INDEX_W'(RECORDS));

  // ---------------------------------------------------------------------------
  // Record memory
  // ---------------------------------------------------------------------------

  // Records are written only while no run looks them up, so the head is
  // read in every clock without a write.
  hd_ram_1p #(
      .WIDTH ($bits(record_t)),
      .DEPTH (RECORDS),
      .MASKED(1'b0)
  ) u_records (
      .clk  (clk),
      .en   (1'b1),
      .we   (write),
      .addr (write ? count[INDEX_W-2:0] : next[layer][INDEX_W-2:0]),
      .wdata({rec_layer, rec_block, rec_passes, rec_bytes}),
      .wmask('1),
      .rdata(head)
  );

  // The head is one clock behind the pointer, so a lookup must come at
  // least two clocks after the take before it.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      head_valid <= 1'b0;
    end else begin
      head_valid <= next[layer] < count;
    end
  end

  assign hit    = head_valid && (head.layer == layer) && (head.block == block);
  assign passes = head.passes;
  assign bytes  = head.bytes;

  // ---------------------------------------------------------------------------
  // Layer queues
  // ---------------------------------------------------------------------------

  // Records arrive layer by layer, so every later layer starts after the
  // newest record.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      count   <= '0;
      first   <= '0;
      next    <= '0;
      overrun <= 1'b0;
    end else begin
      if (clear) begin
        count   <= '0;
        first   <= '0;
        overrun <= 1'b0;
      end else if (write) begin
        count <= count + 1'b1;
        for (int l = 0; l < int'(LAYERS_MAX); l++) begin
          if (l > int'(rec_layer)) begin
            first[l] <= count + 1'b1;
          end
        end
      end else if (rec_valid && rec_ready) begin
        overrun <= 1'b1;
      end

      if (rewind) begin
        next <= first;
      end else if (take) begin
        next[layer] <= next[layer] + 1'b1;
      end
    end
  end

  // records not applied by the run
  always_comb begin
    left = next[LAYERS_MAX-1] != count;
    for (int l = 0; l + 1 < int'(LAYERS_MAX); l++) begin
      if (next[l] != first[l+1]) begin
        left = 1'b1;
      end
    end
  end

endmodule
