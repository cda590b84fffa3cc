// =============================================================================
// hd_rate_records.sv
// Fill records of a tile, kept until hd_t2 takes them
// =============================================================================

module hd_rate_records
  import hd_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               flush,
    input  logic               clear,
    // record of the commit sweep
    input  logic               write,
    input  logic [        3:0] layer,
    input  logic [BLOCK_W-1:0] block,
    input  logic [ PASS_W-1:0] passes,
    // the bits above a block's code-byte area are always zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  LEN_W-1:0] bytes,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [  BLOCK_W:0] free,
    // offer to hd_t2
    input  logic               offer,
    output logic               drained,
    output logic               fill_valid,
    input  logic               fill_ready,
    output logic [        3:0] fill_layer,
    output logic [BLOCK_W-1:0] fill_block,
    output logic [ PASS_W-1:0] fill_passes,
    output logic [  LEN_W-1:0] fill_bytes
);

  localparam int unsigned RECORDS = BLOCKS_MAX;
  localparam int unsigned RECORD_W = $clog2(RECORDS);
  // byte counts lie within a block's code-byte area, as in the slots
  localparam int unsigned STORED_LEN_W = 15;
  localparam int unsigned RECORD_BITS = 4 + BLOCK_W + PASS_W + STORED_LEN_W;
  localparam int unsigned PAIR_W = 32;
  localparam int unsigned REST_W = RECORD_BITS - PAIR_W;

  logic                   held;
  logic [RECORD_BITS-1:0] held_record;
  logic [     RECORD_W:0] written;
  logic [     RECORD_W:0] offered;
  logic                   read;
  logic                   have;
  logic [RECORD_BITS-1:0] record;

  // A record is registered before the write, because it is decided late in
  // the clock from the slot macros' read data.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      held        <= 1'b0;
      held_record <= '0;
    end else begin
      held        <= write;
      held_record <= {layer, block, passes, STORED_LEN_W'(bytes)};
    end
  end

  // The commit sweep writes every record before the offer reads the first,
  // so one port serves both. The low bits of two records share a word, so
  // that the wide memory fills the PDK's 2,048-word macros, and the upper
  // bits are kept apart.
  logic [RECORD_W-1:0]             index;
  logic                            index_odd;
  logic [         1:0][PAIR_W-1:0] pair_wmask;
  logic [         1:0][PAIR_W-1:0] pair_rdata;

  assign index = held ? written[RECORD_W-1:0] : offered[RECORD_W-1:0];
  assign pair_wmask = {{PAIR_W{index[0]}}, {PAIR_W{!index[0]}}};

  always_ff @(posedge clk) begin
    if (read) begin
      index_odd <= index[0];
    end
  end

  hd_ram_1p #(
      .WIDTH(2 * PAIR_W),
      .DEPTH(RECORDS / 2)
  ) u_pairs (
      .clk  (clk),
      .en   (read || held),
      .we   (held),
      .addr (index[RECORD_W-1:1]),
      .wdata({2{held_record[PAIR_W-1:0]}}),
      .wmask(pair_wmask),
      .rdata(pair_rdata)
  );

  assign record[PAIR_W-1:0] = pair_rdata[index_odd];

  hd_ram_1p #(
      .WIDTH (REST_W),
      .DEPTH (RECORDS),
      .MASKED(1'b0)
  ) u_rests (
      .clk  (clk),
      .en   (read || held),
      .we   (held),
      .addr (index),
      .wdata(held_record[RECORD_BITS-1:PAIR_W]),
      .wmask('1),
      .rdata(record[RECORD_BITS-1:PAIR_W])
  );

  assign free        = (BLOCK_W + 1)'(RECORDS) - (BLOCK_W + 1)'(written);
  assign drained     = offered == written && !have && !held;

  // ---------------------------------------------------------------------------
  // Offer
  // ---------------------------------------------------------------------------

  // one record read ahead of the handshake
  assign read        = offer && offered != written && (!have || fill_ready);

  assign fill_valid  = offer && have;
  assign fill_layer  = record[RECORD_BITS-1-:4];
  assign fill_block  = record[PASS_W+STORED_LEN_W+:BLOCK_W];
  assign fill_passes = record[STORED_LEN_W+:PASS_W];
  assign fill_bytes  = LEN_W'(record[STORED_LEN_W-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      written <= '0;
      offered <= '0;
      have    <= 1'b0;
    end else begin
      if (clear) begin
        written <= '0;
        offered <= '0;
      end else if (held) begin
        written <= written + 1'b1;
      end

      if (read) begin
        offered <= offered + 1'b1;
        have    <= 1'b1;
      end else if (fill_valid && fill_ready) begin
        have <= 1'b0;
      end
    end
  end

endmodule
