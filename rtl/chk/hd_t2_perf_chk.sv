// =============================================================================
// hd_t2_perf_chk.sv
// Clocks of the packet stage by cause, one PERF line a tile
// =============================================================================

module hd_t2_perf_chk (
    input logic clk,
    input logic rst_n,
    input logic flush,
    // job handshake and the engine's busy flag
    input logic start,
    input logic busy,
    // counted events
    input logic packet_done,
    input logic block_step,
    input logic coder_op,
    input logic body_beat,
    input logic header_beat,
    input logic entry_beat,
    // Causes of a clock, taken in this order when several hold. The output
    // port carries header and body beats, so each clock in which it moves
    // no byte is charged to what it waits for.
    input logic setup,
    input logic tail,
    input logic out_fire,
    input logic out_stall,
    input logic body_wait,
    input logic fetch_wait,
    input logic coder_wait,
    input logic iter_wait
);

  localparam int unsigned CAUSES = 8;

  longint unsigned tiles;
  longint unsigned total;
  longint unsigned last_out;
  longint unsigned packets;
  longint unsigned blocks;
  longint unsigned ops;
  longint unsigned body;
  longint unsigned header;
  longint unsigned entries;
  longint unsigned by_cause[CAUSES+1];
  logic            active;
  int unsigned     cause;

  always_comb begin
    if (setup) cause = 0;
    else if (tail) cause = 1;
    else if (out_fire) cause = 2;
    else if (out_stall) cause = 3;
    else if (body_wait) cause = 4;
    else if (fetch_wait) cause = 5;
    else if (coder_wait) cause = 6;
    else if (iter_wait) cause = 7;
    else cause = 8;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      active <= 1'b0;
      if (!rst_n) tiles <= 0;
    end else begin
      if (start) begin
        active   <= 1'b1;
        total    <= 1;
        last_out <= 0;
        packets  <= 0;
        blocks   <= 0;
        ops      <= 0;
        body     <= 0;
        header   <= 0;
        entries  <= 0;
        for (int i = 0; i <= CAUSES; i++) by_cause[i] <= 0;
      end else if (active && busy) begin
        total <= total + 1;
        by_cause[cause] <= by_cause[cause] + 1;
        if (packet_done) packets <= packets + 1;
        if (block_step) blocks <= blocks + 1;
        if (coder_op) ops <= ops + 1;
        if (body_beat) body <= body + 1;
        if (header_beat) header <= header + 1;
        if (entry_beat) entries <= entries + 1;
        if (body_beat || header_beat) last_out <= total + 1;
      end else if (active) begin
        active <= 1'b0;
        $display(
            "PERF t2 tile=%0d clocks=%0d last_byte=%0d packets=%0d blocks=%0d coder_ops=%0d body_beats=%0d header_beats=%0d entries=%0d setup=%0d tail=%0d output=%0d out_stall=%0d body_wait=%0d fetch_wait=%0d coder_wait=%0d iter_wait=%0d header_wait=%0d",
            tiles, total, last_out, packets, blocks, ops, body, header, entries, by_cause[0],
            by_cause[1], by_cause[2], by_cause[3], by_cause[4], by_cause[5], by_cause[6],
            by_cause[7], by_cause[8]);
        tiles <= tiles + 1;
      end
    end
  end

endmodule
