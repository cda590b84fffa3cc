// =============================================================================
// hd_t2_parts.sv
// Tile-part and layer byte counts of a run
// =============================================================================

module hd_t2_parts
  import hd_pkg::*;
  import hd_t2_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        flush,
    input  logic                        start,
    input  logic                        add,
    input  logic [    PART_W-1:0]       bin,
    input  logic [           3:0]       layer,
    input  logic [          31:0]       bytes,
    input  logic                        collect,
    output logic                        new_part,
    output logic                        collected,
    output logic [    PART_W-1:0]       parts,
    output logic [ PARTS_MAX-1:0][31:0] part_bytes,
    output logic [LAYERS_MAX-1:0][31:0] layer_bytes
);

  logic [   PART_W-1:0]       last_bin;
  logic                       first_packet;
  logic [PARTS_MAX-1:0]       bin_used;
  logic [PARTS_MAX-1:0][31:0] bin_bytes;
  logic [   PART_W-1:0]       scan;

  assign new_part  = first_packet || (bin != last_bin);
  assign collected = collect && (scan == PART_W'(PARTS_MAX - 1));

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      last_bin     <= '0;
      first_packet <= 1'b1;
      bin_used     <= '0;
      bin_bytes    <= '0;
      scan         <= '0;
      parts        <= '0;
      part_bytes   <= '0;
      layer_bytes  <= '0;
    end else begin
      // packets by bin and by layer
      if (add) begin
        bin_bytes[bin[3:0]] <= bin_bytes[bin[3:0]] + bytes;
        layer_bytes[layer]  <= layer_bytes[layer] + bytes;
        bin_used[bin[3:0]]  <= 1'b1;
        last_bin            <= bin;
        first_packet        <= 1'b0;
      end

      // used bins in order become the tile-parts
      if (collect) begin
        if (bin_used[scan[3:0]]) begin
          part_bytes[parts[3:0]] <= bin_bytes[scan[3:0]];
          parts                  <= parts + 1'b1;
        end
        scan <= scan + 1'b1;
      end
    end
  end

endmodule
