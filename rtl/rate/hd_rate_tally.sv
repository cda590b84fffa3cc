// =============================================================================
// hd_rate_tally.sv
// Byte totals and tile-part bins of dry-run sweeps
// =============================================================================

module hd_rate_tally
  import hd_pkg::*;
  import hd_t2_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       flush,
    input  logic                       tile_start,
    input  logic                       sweep_go,
    input  logic                       commit,
    // A one-packet sweep starts from the kept totals, less its kept packet.
    input  logic                       one_packet,
    input  logic                       keep,
    input  logic                       walk_busy,
    input  logic                       source_busy,
    // packet opened by the source, with its body bytes
    input  logic                       packet_valid,
    input  logic                       packet_kept,
    input  logic [   PART_W-1:0]       packet_bin,
    input  logic [         31:0]       packet_body,
    output logic                       packet_room,
    // packet sizes from the header coder
    input  logic                       header_done,
    input  logic [         31:0]       header_bytes,
    input  logic [         31:0]       header_plain,
    input  logic                       coder_idle,
    output logic                       running,
    output logic                       done,
    output logic [         31:0]       bytes,
    output logic [         31:0]       plain,
    output logic [         15:0]       packets,
    output logic [          4:0]       parts,
    output logic [PARTS_MAX-1:0]       committed_bins,
    output logic [PARTS_MAX-1:0][31:0] bin_bytes,
    // after the layers, each used bin in order moves down to its tile-part
    input  logic                       compact,
    input  logic [    BIN_W-1:0]       compact_bin,
    input  logic [    BIN_W-1:0]       compact_part,
    // largest header bytes of a packet in the last kept full sweep
    output logic [         31:0]       kept_header_max
);

  logic                 walked;
  logic [         15:0] reported;
  logic [PARTS_MAX-1:0] used_bins;
  logic                 pending_valid;
  logic [  PART_W+32:0] pending;
  logic                 pending_kept;
  logic [   PART_W-1:0] pending_bin;
  logic [         31:0] packet_bytes;
  logic [         31:0] packet_plain;
  logic [         31:0] kept_bytes;
  logic [         31:0] kept_plain;
  logic [         31:0] next_bytes;
  logic [         31:0] next_plain;
  logic [         31:0] header_max;
  logic                 sweep_full;

  // ---------------------------------------------------------------------------
  // Body bytes waiting for their header
  // ---------------------------------------------------------------------------

  // The body bytes and bin of a packet are known when it opens, its header
  // bytes when the coder reports it.
  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo #(
      .WIDTH(PART_W + 33),
      .DEPTH(16)
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (packet_valid),
      .in_ready (packet_room),
      .in_data  ({packet_kept, packet_bin, packet_body}),
      .out_valid(pending_valid),
      .out_ready(header_done),
      .out_data (pending),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign pending_kept = pending[PART_W+32];
  assign pending_bin  = pending[PART_W+31:32];
  assign packet_bytes = header_bytes + pending[31:0];
  assign packet_plain = header_plain + pending[31:0];
  assign next_bytes   = pending_kept ? bytes - packet_bytes : bytes + packet_bytes;
  assign next_plain   = pending_kept ? plain - packet_plain : plain + packet_plain;

  // ---------------------------------------------------------------------------
  // Totals
  // ---------------------------------------------------------------------------

  always_comb begin
    parts = '0;
    for (int b = 0; b < int'(PARTS_MAX); b++) begin
      parts = parts + 5'(used_bins[b] || committed_bins[b]);
    end
  end

  assign done = running && walked && !walk_busy && !source_busy && coder_idle &&
                (reported == packets);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      running        <= 1'b0;
      walked         <= 1'b0;
      bytes          <= '0;
      plain          <= '0;
      packets        <= '0;
      reported       <= '0;
      used_bins      <= '0;
      committed_bins <= '0;
      bin_bytes      <= '0;
      kept_bytes     <= '0;
      kept_plain     <= '0;
      header_max     <= '0;
      kept_header_max <= '0;
      sweep_full     <= 1'b0;
    end else begin
      if (tile_start) begin
        committed_bins <= '0;
        bin_bytes      <= '0;
      end

      // A bin moves to a tile-part at or below it, so no bin moves before it
      // is read, and the bins past the last tile-part end at zero, because an
      // unused bin holds no bytes.
      if (compact && committed_bins[compact_bin]) begin
        bin_bytes[compact_bin]  <= '0;
        bin_bytes[compact_part] <= bin_bytes[compact_bin];
      end

      // totals of the last sweep that was kept, or of the base sweep
      if (keep) begin
        kept_bytes <= bytes;
        kept_plain <= plain;
        if (sweep_full) begin
          kept_header_max <= header_max;
        end
      end

      if (sweep_go) begin
        running  <= 1'b1;
        walked   <= 1'b0;
        bytes    <= one_packet ? kept_bytes : '0;
        plain    <= one_packet ? kept_plain : '0;
        packets  <= '0;
        reported <= '0;
        header_max <= '0;
        sweep_full <= !one_packet;
        if (!one_packet) begin
          used_bins <= '0;
        end
      end else if (running) begin
        if (walk_busy) begin
          walked <= 1'b1;
        end
        if (packet_valid) begin
          packets                          <= packets + 1'b1;
          used_bins[packet_bin[BIN_W-1:0]] <= 1'b1;
        end
        if (header_done && pending_valid) begin
          reported <= reported + 1'b1;
          bytes    <= next_bytes;
          plain    <= next_plain;
          if (header_bytes > header_max) begin
            header_max <= header_bytes;
          end
          if (commit) begin
            bin_bytes[pending_bin] <= bin_bytes[pending_bin] + packet_bytes;
          end
        end
        if (done) begin
          running <= 1'b0;
          if (commit) begin
            committed_bins <= committed_bins | used_bins;
          end
        end
      end
    end
  end

endmodule
