// =============================================================================
// tb_t2_fill.sv
// Directed and random test of the fill record queues
// =============================================================================

module tb_t2_fill;

  import hd_pkg::*;

  logic               clk;
  logic               rst_n;
  logic               flush;
  logic               accept;
  logic               clear;
  logic               rec_valid;
  logic               rec_ready;
  logic [        3:0] rec_layer;
  logic [BLOCK_W-1:0] rec_block;
  logic [ PASS_W-1:0] rec_passes;
  logic [  LEN_W-1:0] rec_bytes;
  logic               rewind;
  logic [        3:0] layer;
  logic [BLOCK_W-1:0] block;
  logic               take;
  logic               hit;
  logic [ PASS_W-1:0] passes;
  logic [  LEN_W-1:0] bytes;
  logic               left;
  logic               overrun;

  hd_t2_fill u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .accept    (accept),
      .clear     (clear),
      .rec_valid (rec_valid),
      .rec_ready (rec_ready),
      .rec_layer (rec_layer),
      .rec_block (rec_block),
      .rec_passes(rec_passes),
      .rec_bytes (rec_bytes),
      .rewind    (rewind),
      .layer     (layer),
      .block     (block),
      .take      (take),
      .hit       (hit),
      .passes    (passes),
      .bytes     (bytes),
      .left      (left),
      .overrun   (overrun)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ---------------------------------------------------------------------------
  // Records of one tile
  // ---------------------------------------------------------------------------

  typedef struct {
    int layer;
    int block;
    int passes;
    int bytes;
  } record_t;

  int      errors;
  int      seed;
  int      rounds;
  record_t records[$];

  function automatic int pick(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // Blocks rise within a layer, as the marking walk meets them. Byte counts
  // reach the largest code-byte area, 31,168 bytes.
  function automatic void make_records(int count_max);
    int layers;
    int step;
    records.delete();
    layers = pick(1, int'(LAYERS_MAX));
    for (int l = 0; l < layers; l++) begin
      int k = pick(0, 40);
      while (k < int'(BLOCKS_MAX) && records.size() < count_max) begin
        if ($urandom % 3 != 0) begin
          records.push_back('{l, k, pick(1, 164), pick(1, 31168)});
        end
        step = pick(1, 300);
        k += step;
        if ($urandom % 4 == 0) break;
      end
    end
  endfunction

  task automatic send_records();
    foreach (records[i]) begin
      rec_valid  <= 1'b1;
      rec_layer  <= 4'(records[i].layer);
      rec_block  <= BLOCK_W'(records[i].block);
      rec_passes <= PASS_W'(records[i].passes);
      rec_bytes  <= LEN_W'(records[i].bytes);
      @(posedge clk);
      while (!rec_ready) @(posedge clk);
    end
    rec_valid <= 1'b0;
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Marking walk
  // ---------------------------------------------------------------------------

  // Each record is looked up at its block, after a block without a record
  // where there is a gap. The record at index skip, if any, is not taken.
  task automatic walk(int skip);
    rewind <= 1'b1;
    @(posedge clk);
    rewind <= 1'b0;
    foreach (records[i]) begin
      layer <= 4'(records[i].layer);
      if (records[i].block > 0 && (i == 0 || records[i-1].layer != records[i].layer ||
                                   records[i-1].block + 1 < records[i].block)) begin
        block <= BLOCK_W'(records[i].block - 1);
        repeat (2) @(posedge clk);
        if (hit) begin
          $display("ERROR block %0d of layer %0d hits a record it does not have",
                   records[i].block - 1, records[i].layer);
          errors++;
        end
      end
      block <= BLOCK_W'(records[i].block);
      repeat (2) @(posedge clk);
      if (!hit || passes != PASS_W'(records[i].passes) || bytes != LEN_W'(records[i].bytes)) begin
        $display("ERROR record %0d (layer %0d block %0d): hit %0b passes %0d bytes %0d", i,
                 records[i].layer, records[i].block, hit, passes, bytes);
        errors++;
      end
      if (i != skip) begin
        take <= 1'b1;
        @(posedge clk);
        take <= 1'b0;
      end
    end
    @(posedge clk);
  endtask

  task automatic finish_tile();
    clear  <= 1'b1;
    accept <= 1'b0;
    @(posedge clk);
    clear  <= 1'b0;
    accept <= 1'b1;
    @(posedge clk);
  endtask

  task automatic expect_left(bit expected, string what);
    if (left !== expected) begin
      $display("ERROR %s: left %0b, expected %0b", what, left, expected);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    int skip;
    seed   = 1;
    rounds = 20;
    errors = 0;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("rounds=%d", rounds));
    void'($urandom(seed));

    rst_n     = 1'b0;
    flush     = 1'b0;
    accept    = 1'b1;
    clear     = 1'b0;
    rec_valid = 1'b0;
    rewind    = 1'b0;
    layer     = '0;
    block     = '0;
    take      = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int round = 0; round < rounds; round++) begin
      make_records(200);
      send_records();

      // every record taken
      walk(-1);
      expect_left(1'b0, $sformatf("round %0d, every record taken", round));

      // the last record of a random layer passed over
      if (records.size() != 0) begin
        skip = pick(0, records.size() - 1);
        while (skip + 1 < records.size() && records[skip+1].layer == records[skip].layer) skip++;
        walk(skip);
        expect_left(
            1'b1, $sformatf(
            "round %0d, record %0d of layer %0d passed over", round, skip, records[skip].layer));
      end
      finish_tile();
    end

    // one record more than the memory holds
    records.delete();
    for (int i = 0; i <= int'(BLOCKS_MAX); i++) begin
      records.push_back('{i / int'(BLOCKS_MAX), i % int'(BLOCKS_MAX), 1, 1});
    end
    if (overrun !== 1'b0) begin
      $display("ERROR overrun before the records");
      errors++;
    end
    send_records();
    if (overrun !== 1'b1) begin
      $display("ERROR record %0d beyond the memory not flagged", BLOCKS_MAX);
      errors++;
    end
    finish_tile();
    if (overrun !== 1'b0) begin
      $display("ERROR overrun kept after the tile");
      errors++;
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
