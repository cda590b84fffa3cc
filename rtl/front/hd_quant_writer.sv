// =============================================================================
// hd_quant_writer.sv
// Segment staging buffer, AXI write bursts and readiness
// =============================================================================

module hd_quant_writer
  import hd_pkg::*;
  import hd_quant_pkg::*;
#(
    parameter  int unsigned SEG_BUFFERS = 16,
    localparam int unsigned BUF_DEPTH   = SEG_BUFFERS * SEG_BEATS,
    localparam int unsigned BUF_ADDR_W  = $clog2(BUF_DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // staging writes, one word lane a bank
    input logic [3:0]                 bank_we,
    input logic [3:0][BUF_ADDR_W-1:0] bank_addr,
    input logic [3:0][    COEF_W-1:0] bank_data,

    // finished segments
    input  logic     seg_valid,
    output logic     seg_ready,
    input  hd_qseg_t seg,

    // buffer returned after its last beat is read
    output logic       release_valid,
    output logic [4:0] release_buffer,

    hd_axi_wr_if.client axi,
    hd_rowrdy_if.src    rowrdy,

    // the last report of a tile has been taken
    output logic tile_done,
    output logic tile_done_tile,
    output logic write_error,
    output logic write_error_tile
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(WRITES_MAX + 1);

  typedef struct packed {
    logic [4:0] buffer;
    logic [4:0] beat0;
    logic [4:0] beats;
    logic [3:0] first_words;
    logic [3:0] last_words;
    logic       final_piece;
  } wjob_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } wbeat_t;

  logic live;
  logic out_of_reset;

  // Ports open one clock after reset ends and close as soon as rst_n falls.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  assign live = rst_n && out_of_reset;

  // ---------------------------------------------------------------------------
  // Staging banks
  // ---------------------------------------------------------------------------

  logic                              rd_en;
  logic [BUF_ADDR_W-1:0]             rd_addr;
  logic [           3:0][COEF_W-1:0] rd_words;

  for (genvar bank = 0; bank < 4; bank++) begin : g_bank
    hd_ram_2p #(
        .WIDTH(COEF_W),
        .DEPTH(BUF_DEPTH)
    ) u_bank (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_words[bank]),
        .wr_en  (bank_we[bank]),
        .wr_addr(bank_addr[bank]),
        .wr_data(bank_data[bank]),
        .wr_mask({COEF_W{1'b1}})
    );
  end

  // ---------------------------------------------------------------------------
  // Segment queue
  // ---------------------------------------------------------------------------

  logic        head_valid;
  logic        head_pop;
  hd_qseg_t    head;
  logic        aw_hold;
  logic        drop_segments;
  logic        btag_valid;
  hd_qreport_t btag;

  // A flush drops the segments not yet announced. An address already offered
  // stays up until it is taken, and every burst already announced still gets
  // its data and response, so the port is never left mid-burst.
  assign drop_segments = flush && !axi.awvalid;

  hd_fifo #(
      .WIDTH($bits(hd_qseg_t)),
      .DEPTH(4)
  ) u_seg_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (drop_segments),
      .in_valid (seg_valid),
      .in_ready (seg_ready),
      .in_data  (seg),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------------
  // Address channel
  // ---------------------------------------------------------------------------

  logic                          second_piece;
  logic        [            8:0] page_left;
  logic        [            4:0] first_beats;
  logic                          split;
  logic        [            4:0] piece_beats;
  logic        [BEAT_ADDR_W-1:0] piece_addr;
  logic        [    COUNT_W-1:0] outstanding;
  logic        [    COUNT_W-1:0] report_count;
  logic                          wjob_ready;
  logic                          btag_ready;
  logic                          aw_fire;
  logic                          b_fire;
  wjob_t                         wjob_in;
  hd_qreport_t                   btag_in;

  // Bursts stop at a 4 KB page, so a segment can take two.
  assign page_left = 9'd256 - {1'b0, head.beat_addr[7:0]};
  assign split = (9'(head.beats) > page_left);
  assign first_beats = split ? 5'(page_left) : head.beats;
  assign piece_beats = second_piece ? (head.beats - first_beats) : first_beats;
  assign piece_addr = second_piece ? (head.beat_addr + BEAT_ADDR_W'(first_beats)) : head.beat_addr;

  assign axi.awvalid = head_valid && live && wjob_ready && btag_ready && (!flush || aw_hold)
                     && (outstanding < COUNT_W'(WRITES_MAX))
                     && (32'(outstanding) + 32'(report_count) < WRITES_MAX);
  assign axi.awaddr = {piece_addr, 4'b0000};
  assign axi.awlen = 8'(piece_beats - 5'd1);
  assign aw_fire = axi.awvalid && axi.awready;
  assign head_pop = aw_fire && (second_piece || !split);

  always_comb begin
    wjob_in.buffer      = head.buffer;
    wjob_in.beat0       = second_piece ? first_beats : 5'd0;
    wjob_in.beats       = piece_beats;
    wjob_in.first_words = second_piece ? 4'hf : head.first_words;
    wjob_in.last_words  = (split && !second_piece) ? 4'hf : head.last_words;
    wjob_in.final_piece = second_piece || !split;
    btag_in             = head.report;
    if (split && !second_piece) begin
      btag_in.valid = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_piece <= 1'b0;
      outstanding  <= '0;
      aw_hold      <= 1'b0;
    end else begin
      if (drop_segments) begin
        second_piece <= 1'b0;
      end else if (aw_fire) begin
        second_piece <= split && !second_piece;
      end
      outstanding <= outstanding + COUNT_W'(aw_fire) - COUNT_W'(b_fire && btag_valid);
      aw_hold     <= axi.awvalid && !axi.awready;
    end
  end

  // ---------------------------------------------------------------------------
  // Data channel
  // ---------------------------------------------------------------------------

  logic wjob_valid;
  logic wjob_pop;
  wjob_t wjob;
  logic [4:0] beat_index;
  logic read_pending;
  logic read_last;
  logic [3:0] read_words;
  // Reads stop while the output FIFO has no room, so its in_ready is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  wbeat_t out_in;
  wbeat_t out_beat;
  logic out_valid;

  hd_fifo #(
      .WIDTH($bits(wjob_t)),
      .DEPTH(4)
  ) u_wjob_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (aw_fire),
      .in_ready (wjob_ready),
      .in_data  (wjob_in),
      .out_valid(wjob_valid),
      .out_ready(wjob_pop),
      .out_data (wjob),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign rd_en = wjob_valid && (32'(out_count) + 32'(read_pending) < OUT_DEPTH);
  assign rd_addr = BUF_ADDR_W'({wjob.buffer, 4'b0000}) + BUF_ADDR_W'(wjob.beat0 + beat_index);
  assign wjob_pop = rd_en && (beat_index == wjob.beats - 5'd1);

  assign release_valid = wjob_pop && wjob.final_piece;
  assign release_buffer = wjob.buffer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_index   <= '0;
      read_pending <= 1'b0;
    end else begin
      read_pending <= rd_en;
      if (wjob_pop) begin
        beat_index <= '0;
      end else if (rd_en) begin
        beat_index <= beat_index + 5'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      read_last <= wjob_pop;
      read_words <= ((beat_index == 5'd0) ? wjob.first_words : 4'hf)
                  & (wjob_pop ? wjob.last_words : 4'hf);
    end
  end

  always_comb begin
    out_in.data = rd_words;
    out_in.last = read_last;
    for (int word = 0; word < 4; word++) begin
      out_in.strb[4*word+:4] = {4{read_words[word]}};
    end
  end

  hd_fifo #(
      .WIDTH($bits(wbeat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (read_pending),
      .in_ready (out_ready),
      .in_data  (out_in),
      .out_valid(out_valid),
      .out_ready(axi.wready),
      .out_data (out_beat),
      .count    (out_count)
  );

  assign axi.wvalid = out_valid && live;
  assign axi.wdata  = out_beat.data;
  assign axi.wstrb  = out_beat.strb;
  assign axi.wlast  = out_beat.last;

  // ---------------------------------------------------------------------------
  // Responses and readiness
  // ---------------------------------------------------------------------------

  // Room for a report is reserved when its burst is announced.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        report_ready;
  hd_qreport_t report;
  /* verilator lint_on UNUSEDSIGNAL */

  assign axi.bready       = live;
  assign b_fire           = axi.bvalid && axi.bready;
  assign write_error      = b_fire && axi.bresp[1] && !flush;
  assign write_error_tile = btag.tile;

  hd_fifo #(
      .WIDTH($bits(hd_qreport_t)),
      .DEPTH(WRITES_MAX)
  ) u_btag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (aw_fire),
      .in_ready (btag_ready),
      .in_data  (btag_in),
      .out_valid(btag_valid),
      .out_ready(b_fire),
      .out_data (btag),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  hd_fifo #(
      .WIDTH($bits(hd_qreport_t)),
      .DEPTH(WRITES_MAX)
  ) u_report_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (b_fire && btag_valid && btag.valid && !flush),
      .in_ready (report_ready),
      .in_data  (btag),
      .out_valid(rowrdy.valid),
      .out_ready(rowrdy.ready),
      .out_data (report),
      .count    (report_count)
  );

  assign rowrdy.slot      = report.slot;
  assign rowrdy.seq       = report.seq;
  assign rowrdy.comp      = report.comp;
  assign rowrdy.res       = report.res;
  assign rowrdy.band      = report.band;
  assign rowrdy.block_row = report.block_row;
  assign rowrdy.tile_end  = report.tile_end;

  // Reports leave in completion order and a tile's last report follows the
  // response of its last burst, so no write of the tile is outstanding then.
  assign tile_done        = rowrdy.valid && rowrdy.ready && report.tile_end;
  assign tile_done_tile   = report.tile;

endmodule
