// =============================================================================
// hd_ingest_lane.sv
// Read-data buffer and sample unpacker of one source
// =============================================================================

module hd_ingest_lane
  import hd_pkg::*;
#(
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned PTR_W  = $clog2(DEPTH),
    localparam int unsigned ROOM_W = $clog2(DEPTH + 1)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        flush,
    input  logic                        wr_en,
    input  logic [AXI_DATA_W-1:0]       wr_data,
    input  logic                        reserve,
    input  logic [           4:0]       reserve_beats,
    output logic [    ROOM_W-1:0]       room,
    input  logic                        start,
    input  logic [           3:0]       start_offset,
    input  logic                        want_pair,
    output logic                        ready,
    output logic [           1:0][15:0] sample,
    input  logic                        take,
    input  logic                        take_row_end,
    input  logic [           3:0]       next_offset
);

  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;

  // ---------------------------------------------------------------------------
  // Beat buffer
  // ---------------------------------------------------------------------------

  logic [     PTR_W-1:0] wr_ptr;
  logic [     PTR_W-1:0] rd_ptr;
  logic [    ROOM_W-1:0] stored;
  logic [    ROOM_W-1:0] used;
  logic                  rd_en;
  logic [AXI_DATA_W-1:0] rd_data;

  hd_ram_2p #(
      .WIDTH (AXI_DATA_W),
      .DEPTH (DEPTH),
      .MASKED(1'b0)
  ) u_buffer (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_ptr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_ptr),
      .wr_data(wr_data),
      .wr_mask('1)
  );

  // ---------------------------------------------------------------------------
  // Two-beat window
  // ---------------------------------------------------------------------------

  logic [1:0]                 win_valid;
  logic [1:0][AXI_DATA_W-1:0] win_data;
  logic                       in_flight;
  logic [3:0]                 position;
  logic [5:0]                 span_end;
  logic                       straddle;
  logic [1:0]                 pops;

  assign span_end = 6'(position) + (want_pair ? 6'd4 : 6'd2);
  assign straddle = (span_end > 6'(BEAT_BYTES));
  assign ready = win_valid[0] && (!straddle || win_valid[1]);
  assign rd_en = (stored != '0) && (2'(win_valid[0]) + 2'(win_valid[1]) + 2'(in_flight) < 2'd2);

  // A row end drops every beat the row touched, because the next row starts
  // with a beat of its own.
  always_comb begin
    pops = 2'd0;
    if (take) begin
      if (take_row_end) begin
        pops = straddle ? 2'd2 : 2'd1;
      end else if (span_end >= 6'(BEAT_BYTES)) begin
        pops = 2'd1;
      end
    end
  end

  always_comb begin
    logic [2*AXI_DATA_W-1:0] window;
    window = {win_data[1], win_data[0]};
    sample[0] = window[{1'b0, position, 3'b000}+:16];
    sample[1] = window[{1'b0, position, 3'b000}+16+:16];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      win_valid <= '0;
      in_flight <= 1'b0;
      position  <= '0;
      wr_ptr    <= '0;
      rd_ptr    <= '0;
      stored    <= '0;
      used      <= '0;
    end else begin
      logic [1:0]                 valid_next;
      logic [1:0][AXI_DATA_W-1:0] data_next;
      valid_next = win_valid;
      data_next  = win_data;
      case (pops)
        2'd1: begin
          valid_next   = {1'b0, win_valid[1]};
          data_next[0] = win_data[1];
        end
        2'd2: valid_next = 2'b00;
        default: ;
      endcase
      if (in_flight) begin
        if (!valid_next[0]) begin
          valid_next[0] = 1'b1;
          data_next[0]  = rd_data;
        end else begin
          valid_next[1] = 1'b1;
          data_next[1]  = rd_data;
        end
      end
      win_valid <= valid_next;
      win_data  <= data_next;
      in_flight <= rd_en;

      if (start) begin
        position <= start_offset;
      end else if (take) begin
        position <= take_row_end ? next_offset : span_end[3:0];
      end

      if (wr_en) begin
        wr_ptr <= wr_ptr + PTR_W'(1);
      end
      if (rd_en) begin
        rd_ptr <= rd_ptr + PTR_W'(1);
      end
      stored <= stored + ROOM_W'(wr_en) - ROOM_W'(rd_en);
      used   <= used + (reserve ? ROOM_W'(reserve_beats) : '0) - ROOM_W'(pops);
    end
  end

  assign room = ROOM_W'(DEPTH) - used;

endmodule
