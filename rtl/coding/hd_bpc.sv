// =============================================================================
// hd_bpc.sv
// Pass-parallel bit-plane coder of one lane
// =============================================================================

// The lane parameter QUEUE_DEPTH shadows the package default of the same name.
/* verilator lint_off VARHIDDEN */
module hd_bpc
  import hd_pkg::*;
  import hd_bpc_pkg::*;
#(
    parameter int unsigned CB_MAX_LOG2 = 6,
    parameter int unsigned QUEUE_DEPTH = 8
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          flush,
    output logic                          idle,
    input  logic                          fill_valid,
    input  logic         [           9:0] fill_addr,
    input  logic         [AXI_DATA_W-1:0] fill_data,
    input  logic                          start_valid,
    output logic                          start_ready,
    // The descriptor also carries fields for the MQ coder and the hull.
    /* verilator lint_off UNUSEDSIGNAL */
    input  hd_blk_t                       blk,
    /* verilator lint_on UNUSEDSIGNAL */
           hd_sym_if.src                  sym,
    output logic                          dist_valid,
    input  logic                          dist_ready,
    output hd_dist_t                      dist_data,
    output logic                          zero_planes_valid,
    output logic         [   PLANE_W-1:0] zero_planes
);
  /* verilator lint_on VARHIDDEN */

  localparam int unsigned ENTRY_W = 2 * CB_MAX_LOG2 - 2 - BANK_W;
  localparam int unsigned ENTRIES = 1 << ENTRY_W;
  localparam int unsigned STRIPES_MAX = 1 << (CB_MAX_LOG2 - 2);
  localparam int unsigned STRIPE_IDX_W = CB_MAX_LOG2 - 2;
  localparam int unsigned PASSES = 3;
  localparam int unsigned QUEUED_W = $bits(hd_bpc_queued_t);
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Block state
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    BLK_IDLE,
    BLK_SCAN,
    BLK_SCAN_LAST,
    BLK_SCAN_SAVE,
    BLK_PLANES,
    BLK_CODE
  } blk_state_e;

  typedef enum logic [1:0] {
    SEL_SIG   = 2'd0,
    SEL_REF   = 2'd1,
    SEL_CLEAN = 2'd2,
    SEL_END   = 2'd3
  } select_e;

  blk_state_e               state;
  hd_band_e                 band;
  logic       [STYLE_W-1:0] style;
  logic       [        6:0] width;
  logic       [        6:0] height;
  logic       [        2:0] row_shift;
  logic       [        7:0] stripes;
  logic       [        7:0] groups;
  logic       [        4:0] roi_shift;
  logic       [PLANE_W-1:0] planes;
  logic       [PLANE_W-1:0] top;
  logic                     block_start;

  assign idle        = (state == BLK_IDLE);
  assign start_ready = (state == BLK_IDLE);
  assign block_start = start_valid && start_ready;

  // ---------------------------------------------------------------------------
  // Memories
  // ---------------------------------------------------------------------------

  // Each bank word holds four coefficients of a row and their visited
  // flags with the plane tag. A fill writes the tag as unused, so the flags of
  // a new block need no clearing.
  localparam int unsigned WORD_W = AXI_DATA_W + ETA_W;

  logic [     BANKS-1:0]                  bank_en;
  logic [     BANKS-1:0]                  bank_we;
  logic [     BANKS-1:0][    ENTRY_W-1:0] bank_addr;
  logic [     BANKS-1:0][     WORD_W-1:0] bank_wdata;
  logic [     BANKS-1:0][     WORD_W-1:0] bank_wmask;
  logic [     BANKS-1:0][     WORD_W-1:0] bank_rdata;
  logic [     BANKS-1:0][ AXI_DATA_W-1:0] coef_rdata;

  // The row memories hold the last and the first row of every stripe, which
  // a window reads as its rows above and below, written by the summary scan.
  logic [           1:0]                  rows_en;
  logic [           1:0]                  rows_we;
  logic [           1:0][    ENTRY_W-1:0] rows_addr;
  logic [           1:0][EDGE_WORD_W-1:0] rows_wdata;
  logic [           1:0][EDGE_WORD_W-1:0] rows_wmask;
  logic [           1:0][EDGE_WORD_W-1:0] rows_rdata;

  logic [READ_BANKS-1:0][      ETA_W-1:0] eta_rdata;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    hd_ram_1p #(
        .WIDTH(WORD_W),
        .DEPTH(ENTRIES)
    ) u_coef (
        .clk  (clk),
        .en   (bank_en[b]),
        .we   (bank_we[b]),
        .addr (bank_addr[b]),
        .wdata(bank_wdata[b]),
        .wmask(bank_wmask[b]),
        .rdata(bank_rdata[b])
    );

    assign coef_rdata[b] = bank_rdata[b][AXI_DATA_W-1:0];
    assign eta_rdata[b]  = bank_rdata[b][AXI_DATA_W+:ETA_W];
  end

  for (genvar m = 0; m < 2; m++) begin : g_rows
    hd_ram_1p #(
        .WIDTH(EDGE_WORD_W),
        .DEPTH(ENTRIES)
    ) u_rows (
        .clk  (clk),
        .en   (rows_en[m]),
        .we   (rows_we[m]),
        .addr (rows_addr[m]),
        .wdata(rows_wdata[m]),
        .wmask(rows_wmask[m]),
        .rdata(rows_rdata[m])
    );

    assign eta_rdata[BANKS+m] = rows_rdata[m][EDGE_DATA_W+:ETA_W];
  end

  // Samples are decoded once at the banks for every engine. Every engine that
  // reads is in the plane last started, because a plane starts only after the
  // passes of the plane before have made their last reads.
  hd_bpc_masks_t                        masks;
  hd_bpc_sample_t [READ_BANKS-1:0][3:0] bank_samples;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int j = 0; j < 4; j++) begin
        bank_samples[b][j] = decode(coef_rdata[b][32*j+:32], 1'b1, masks);
      end
    end
    for (int m = 0; m < 2; m++) begin
      for (int j = 0; j < 4; j++) begin
        bank_samples[BANKS+m][j] =
            edge_decode(rows_rdata[m][EDGE_SAMPLE_W*j+:EDGE_SAMPLE_W], masks);
      end
    end
  end

  // The summary is written only while the block is scanned and read only
  // while it is coded, so one port is enough. A word holds four groups of a
  // stripe. With 64 words it is declared at the depth of the 256-word macro,
  // which is then smaller than the same bits in flops.
  localparam int unsigned PART_W = CB_MAX_LOG2 - 4;
  localparam int unsigned SUMMARY_WORDS = STRIPES_MAX << PART_W;
  localparam int unsigned SUMMARY_DEPTH = (SUMMARY_WORDS >= 64) ? 256 : SUMMARY_WORDS;
  localparam int unsigned SUMMARY_AW = $clog2(SUMMARY_DEPTH);

  logic                      sum_rd_en;
  logic [    SUMMARY_AW-1:0] sum_rd_addr;
  logic [SUMMARY_WORD_W-1:0] sum_rdata;
  logic                      sum_wr_en;
  logic [    SUMMARY_AW-1:0] sum_wr_addr;
  logic [SUMMARY_WORD_W-1:0] sum_wr_data;

  hd_ram_1p #(
      .WIDTH(SUMMARY_WORD_W),
      .DEPTH(SUMMARY_DEPTH)
  ) u_summary (
      .clk  (clk),
      .en   (sum_rd_en || sum_wr_en),
      .we   (sum_wr_en),
      .addr (sum_wr_en ? sum_wr_addr : sum_rd_addr),
      .wdata(sum_wr_data),
      .wmask('1),
      .rdata(sum_rdata)
  );

  // ---------------------------------------------------------------------------
  // Pass engines
  // ---------------------------------------------------------------------------

  logic             [ PASSES-1:0]                                  engine_start_valid;
  logic             [ PASSES-1:0]                                  engine_start_ready;
  hd_bpc_progress_t [ PASSES-1:0]                                  progress;
  logic             [ PASSES-1:0]                                  sum_req;
  logic             [ PASSES-1:0][           7:0]                  sum_stripe;
  logic             [ PASSES-1:0][           1:0]                  sum_part;
  logic             [ PASSES-1:0]                                  sum_grant;
  logic             [ PASSES-1:0][  WIN_ROWS-1:0]                  rd_req;
  logic             [ PASSES-1:0][  WIN_ROWS-1:0][READ_BANK_W-1:0] rd_bank;
  logic             [ PASSES-1:0][  WIN_ROWS-1:0][    ENTRY_W-1:0] rd_entry;
  logic             [ PASSES-1:0][  WIN_ROWS-1:0]                  rd_grant;
  // Only the significance pass writes visited flags, so the other outputs are left open.
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [ PASSES-1:0][ETA_WRITES-1:0]                  eta_we;
  logic             [ PASSES-1:0][ETA_WRITES-1:0][READ_BANK_W-1:0] eta_bank;
  logic             [ PASSES-1:0][ETA_WRITES-1:0][    ENTRY_W-1:0] eta_entry;
  logic             [ PASSES-1:0][ETA_WRITES-1:0][      ETA_W-1:0] eta_wdata;
  logic             [ PASSES-1:0][ETA_WRITES-1:0][      ETA_W-1:0] eta_wmask;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [ PASSES-1:0]                                  push_valid;
  logic             [ PASSES-1:0]                                  push_ready;
  hd_sym_t          [ PASSES-1:0]                                  push_sym;
  logic             [ PASSES-1:0]                                  engine_dist_valid;
  logic             [ PASSES-1:0]                                  engine_dist_ready;
  hd_dist_t         [ PASSES-1:0]                                  engine_dist;
  logic             [PLANE_W-1:0]                                  next_plane;
  logic             [        1:0]                                  rotate;

  for (genvar e = 0; e < PASSES; e++) begin : g_pass
    hd_bpc_pass #(
        .KIND       (hd_pass_e'(e)),
        .CB_MAX_LOG2(CB_MAX_LOG2)
    ) u_pass (
        .clk        (clk),
        .rst_n      (rst_n),
        .flush      (flush),
        .block_start(block_start),
        .band       (band),
        .style      (style),
        .width      (width),
        .height     (height),
        .row_shift  (row_shift),
        .stripes    (stripes),
        .groups     (groups),
        .top        (top),
        .roi_shift  (roi_shift),
        .start_valid(engine_start_valid[e]),
        .start_ready(engine_start_ready[e]),
        .start_plane(next_plane),
        .progress   (progress[e]),
        .lead_sig   (progress[PASS_SIG]),
        .lead_ref   (progress[PASS_REF]),
        .sum_req    (sum_req[e]),
        .sum_stripe (sum_stripe[e]),
        .sum_part   (sum_part[e]),
        .sum_grant  (sum_grant[e]),
        .sum_data   (sum_rdata),
        .rd_req     (rd_req[e]),
        .rd_bank    (rd_bank[e]),
        .rd_entry   (rd_entry[e]),
        .rd_grant   (rd_grant[e]),
        .sample_data(bank_samples),
        .eta_data   (eta_rdata),
        .eta_we     (eta_we[e]),
        .eta_bank   (eta_bank[e]),
        .eta_entry  (eta_entry[e]),
        .eta_wdata  (eta_wdata[e]),
        .eta_wmask  (eta_wmask[e]),
        .push_valid (push_valid[e]),
        .push_ready (push_ready[e]),
        .push_sym   (push_sym[e]),
        .dist_valid (engine_dist_valid[e]),
        .dist_ready (engine_dist_ready[e]),
        .dist_data  (engine_dist[e])
    );
  end

  // ---------------------------------------------------------------------------
  // Read arbiters
  // ---------------------------------------------------------------------------

  logic [READ_BANKS-1:0]              bank_write;
  logic [READ_BANKS-1:0]              bank_read;
  logic [READ_BANKS-1:0][ENTRY_W-1:0] bank_entry;

  hd_bpc_arbiter #(
      .CB_MAX_LOG2(CB_MAX_LOG2),
      .SUMMARY_AW (SUMMARY_AW)
  ) u_arbiter (
      .rotate     (rotate),
      .rd_req     (rd_req),
      .rd_bank    (rd_bank),
      .rd_entry   (rd_entry),
      .rd_grant   (rd_grant),
      .bank_write (bank_write),
      .bank_read  (bank_read),
      .bank_entry (bank_entry),
      .sum_req    (sum_req),
      .sum_stripe (sum_stripe),
      .sum_part   (sum_part),
      .sum_grant  (sum_grant),
      .sum_rd_en  (sum_rd_en),
      .sum_rd_addr(sum_rd_addr)
  );

  // ---------------------------------------------------------------------------
  // Summary scan
  // ---------------------------------------------------------------------------

  logic [           7:0]              scan_stripe;
  logic [           7:0]              scan_group;
  logic                               scan_take;
  logic [           7:0]              scan_stripe_q;
  logic [           7:0]              scan_group_q;
  logic [           3:0][ BANK_W-1:0] scan_bank;
  logic [           3:0][ BANK_W-1:0] scan_bank_q;
  logic [           3:0][ENTRY_W-1:0] scan_entry;
  logic [           3:0][        1:0] scan_row;
  logic [AXI_DATA_W-1:0]              scan_first;
  logic [AXI_DATA_W-1:0]              scan_last;
  logic                               save_take;
  logic [      NB_W-1:0]              save_max;

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      logic [9:0] beat;
      beat          = (10'({scan_stripe, 2'b00} + 10'(i)) << row_shift) | 10'(scan_group);
      scan_bank[i]  = bank_of(beat);
      scan_entry[i] = ENTRY_W'(beat >> BANK_W);
    end
  end

  // The four rows of a stripe are in four different banks.
  always_comb begin
    scan_row = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int i = 0; i < 4; i++) begin
        if (scan_bank_q[i] == BANK_W'(b)) begin
          scan_row[b] = 2'(i);
        end
      end
    end
    scan_first = coef_rdata[scan_bank_q[0]];
    scan_last  = coef_rdata[scan_bank_q[3]];
  end

  hd_bpc_summary #(
      .CB_MAX_LOG2(CB_MAX_LOG2),
      .SUMMARY_AW (SUMMARY_AW)
  ) u_summary_scan (
      .clk        (clk),
      .bank_rows  (coef_rdata),
      .bank_row   (scan_row),
      .scan_stripe(scan_stripe_q),
      .scan_group (scan_group_q),
      .save_take  (save_take),
      .width      (width),
      .height     (height),
      .groups     (groups),
      .roi_shift  (roi_shift),
      .save_max   (save_max),
      .sum_wr_en  (sum_wr_en),
      .sum_wr_addr(sum_wr_addr),
      .sum_wr_data(sum_wr_data)
  );

  // ---------------------------------------------------------------------------
  // Memory ports
  // ---------------------------------------------------------------------------

  logic [BANK_W-1:0] fill_bank;

  assign fill_bank = bank_of(fill_addr);

  // A visited-flag write of the significance pass takes its bank for the
  // clock, and reads of that bank wait.
  always_comb begin
    for (int b = 0; b < READ_BANKS; b++) begin
      bank_write[b] = 1'b0;
      for (int i = 0; i < ETA_WRITES; i++) begin
        if (eta_we[PASS_SIG][i] && eta_bank[PASS_SIG][i] == READ_BANK_W'(b)) begin
          bank_write[b] = (state != BLK_IDLE) && (state != BLK_SCAN);
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_en[b]    = 1'b0;
      bank_we[b]    = 1'b0;
      bank_addr[b]  = '0;
      bank_wdata[b] = {ETA_TAG_NONE, 4'b0000, fill_data};
      bank_wmask[b] = '1;
      case (state)
        BLK_IDLE: begin
          bank_en[b]   = fill_valid && (fill_bank == BANK_W'(b));
          bank_we[b]   = 1'b1;
          bank_addr[b] = ENTRY_W'(fill_addr >> BANK_W);
        end
        BLK_SCAN: begin
          for (int i = 0; i < 4; i++) begin
            if (scan_bank[i] == BANK_W'(b)) begin
              bank_en[b]   = 1'b1;
              bank_addr[b] = scan_entry[i];
            end
          end
        end
        default: begin
          bank_en[b]   = bank_read[b];
          bank_addr[b] = bank_entry[b];
          for (int i = 0; i < 4; i++) begin
            if (eta_we[PASS_SIG][i] && eta_bank[PASS_SIG][i] == READ_BANK_W'(b)) begin
              bank_en[b]    = 1'b1;
              bank_we[b]    = 1'b1;
              bank_addr[b]  = eta_entry[PASS_SIG][i];
              // coefficient bits are masked off and keep the fill data
              bank_wdata[b] = {eta_wdata[PASS_SIG][i], fill_data};
              bank_wmask[b] = {eta_wmask[PASS_SIG][i], AXI_DATA_W'(0)};
            end
          end
        end
      endcase
    end
  end

  // The scan writes every row memory word, with the tag unused, two clocks
  // after it reads the stripe rows, and the engines read them only later.
  logic [        1:0][EDGE_DATA_W-1:0] rows_scan;
  logic [ENTRY_W-1:0]                  rows_scan_addr;

  always_ff @(posedge clk) begin
    if (scan_take) begin
      for (int j = 0; j < 4; j++) begin
        rows_scan[0][EDGE_SAMPLE_W*j+:EDGE_SAMPLE_W] <= edge_sample(scan_last[32*j+:32]);
        rows_scan[1][EDGE_SAMPLE_W*j+:EDGE_SAMPLE_W] <= edge_sample(scan_first[32*j+:32]);
      end
      rows_scan_addr <= ENTRY_W'({STRIPE_IDX_W'(scan_stripe_q), STRIPE_IDX_W'(scan_group_q)});
    end
  end

  always_comb begin
    for (int m = 0; m < 2; m++) begin
      rows_en[m]    = bank_read[BANKS+m];
      rows_we[m]    = 1'b0;
      rows_addr[m]  = bank_entry[BANKS+m];
      rows_wdata[m] = {ETA_TAG_NONE, 4'b0000, rows_scan[m]};
      rows_wmask[m] = '1;
      if (save_take) begin
        rows_en[m]   = 1'b1;
        rows_we[m]   = 1'b1;
        rows_addr[m] = rows_scan_addr;
      end
      for (int i = 4; i < ETA_WRITES; i++) begin
        if (eta_we[PASS_SIG][i] && eta_bank[PASS_SIG][i] == READ_BANK_W'(BANKS + m) &&
            (state != BLK_IDLE) && (state != BLK_SCAN)) begin
          rows_en[m]    = 1'b1;
          rows_we[m]    = 1'b1;
          rows_addr[m]  = eta_entry[PASS_SIG][i];
          rows_wdata[m] = {eta_wdata[PASS_SIG][i], rows_scan[m]};
          rows_wmask[m] = {eta_wmask[PASS_SIG][i], EDGE_DATA_W'(0)};
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol queues and drain
  // ---------------------------------------------------------------------------

  logic           [PASSES-1:0]                  queue_valid;
  logic           [PASSES-1:0]                  queue_ready;
  logic           [PASSES-1:0]                  bypass;
  hd_sym_t        [PASSES-1:0]                  queue_sym;
  hd_bpc_queued_t [PASSES-1:0]                  queue_out;
  // Queue levels are not needed, because in_ready already flags a full queue.
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [PASSES-1:0][QUEUE_CNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar e = 0; e < PASSES; e++) begin : g_queue
    hd_fifo #(
        .WIDTH(QUEUED_W),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .in_valid (push_valid[e] && !bypass[e]),
        .in_ready (push_ready[e]),
        .in_data  (queue_pack(push_sym[e])),
        .out_valid(queue_valid[e]),
        .out_ready(queue_ready[e]),
        .out_data (queue_out[e]),
        .count    (queue_count[e])
    );

    assign queue_sym[e] = queue_unpack(queue_out[e]);
  end

  select_e               drain_sel;
  logic    [PLANE_W-1:0] drain_plane;
  logic                  drain_active;
  logic                  drain_fire;
  select_e               dist_sel;
  logic    [PLANE_W-1:0] dist_plane;
  logic                  dist_active;

  assign rotate = (drain_sel == SEL_END) ? 2'd0 : 2'(drain_sel);

  // A symbol pushed into the drained queue while it is empty goes to the MQ
  // coder in the same clock, and enters the queue only if it is not taken.
  always_comb begin
    sym.valid   = 1'b0;
    sym.sym     = '0;
    sym.sym.op  = SYM_BLOCK_END;
    queue_ready = '0;
    bypass      = '0;
    // the zero bit-plane report leads the first symbol by a clock
    if (drain_active && !zero_planes_valid) begin
      if (drain_sel == SEL_END) begin
        sym.valid = 1'b1;
      end else if (queue_valid[drain_sel]) begin
        sym.valid              = 1'b1;
        sym.sym                = queue_sym[drain_sel];
        queue_ready[drain_sel] = sym.ready;
      end else begin
        sym.valid         = push_valid[drain_sel];
        sym.sym           = push_sym[drain_sel];
        bypass[drain_sel] = sym.ready;
      end
    end
  end

  assign drain_fire = sym.valid && sym.ready;

  always_comb begin
    dist_valid        = 1'b0;
    dist_data         = '0;
    engine_dist_ready = '0;
    if (dist_active) begin
      dist_valid                  = engine_dist_valid[dist_sel];
      dist_data                   = engine_dist[dist_sel];
      engine_dist_ready[dist_sel] = dist_ready;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------

  logic [PASSES-1:0] start_pending;
  logic              plane_advance;

  assign engine_start_valid = start_pending;
  // The refinement pass can still read the last stripe after the cleanup pass
  // has scanned it, so the next plane waits for both, because samples are
  // decoded at the banks for one plane only.
  assign plane_advance = (state == BLK_CODE) && (next_plane != '0) &&
      progress[PASS_CLEAN].active && progress[PASS_CLEAN].scanned &&
      (progress[PASS_CLEAN].plane == next_plane) && (start_pending == '0) &&
      (!progress[PASS_REF].active || progress[PASS_REF].scanned);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state             <= BLK_IDLE;
      scan_stripe       <= '0;
      scan_group        <= '0;
      scan_take         <= 1'b0;
      save_take         <= 1'b0;
      top               <= '0;
      start_pending     <= '0;
      next_plane        <= '0;
      drain_active      <= 1'b0;
      drain_sel         <= SEL_CLEAN;
      drain_plane       <= '0;
      dist_active       <= 1'b0;
      dist_sel          <= SEL_CLEAN;
      dist_plane        <= '0;
      zero_planes_valid <= 1'b0;
    end else begin
      zero_planes_valid <= 1'b0;
      scan_take         <= (state == BLK_SCAN);
      save_take         <= scan_take;
      start_pending     <= start_pending & ~engine_start_ready;

      case (state)
        BLK_IDLE: begin
          if (block_start) begin
            state       <= BLK_SCAN;
            scan_stripe <= '0;
            scan_group  <= '0;
            top         <= '0;
          end
        end

        BLK_SCAN: begin
          if (scan_group + 1'b1 < groups) begin
            scan_group <= scan_group + 1'b1;
          end else begin
            scan_group <= '0;
            if (scan_stripe + 1'b1 < stripes) begin
              scan_stripe <= scan_stripe + 1'b1;
            end else begin
              state <= BLK_SCAN_LAST;
            end
          end
        end

        BLK_SCAN_LAST: begin
          state <= BLK_SCAN_SAVE;
        end

        BLK_SCAN_SAVE: begin
          state <= BLK_PLANES;
        end

        BLK_PLANES: begin
          state             <= BLK_CODE;
          zero_planes_valid <= 1'b1;
          drain_active      <= 1'b1;
          drain_plane       <= top - 1'b1;
          dist_plane        <= top - 1'b1;
          next_plane        <= top - 1'b1;
          if (top == '0) begin
            drain_sel   <= SEL_END;
            dist_active <= 1'b0;
          end else begin
            drain_sel                 <= SEL_CLEAN;
            dist_sel                  <= SEL_CLEAN;
            dist_active               <= 1'b1;
            start_pending[PASS_CLEAN] <= 1'b1;
          end
        end

        BLK_CODE: begin
          if (plane_advance) begin
            next_plane    <= next_plane - 1'b1;
            start_pending <= '1;
          end

          if (drain_fire) begin
            if (drain_sel == SEL_END) begin
              drain_active <= 1'b0;
            end else if (sym.sym.op == SYM_PASS_END) begin
              case (drain_sel)
                SEL_SIG: drain_sel <= SEL_REF;
                SEL_REF: drain_sel <= SEL_CLEAN;
                default: begin
                  if (drain_plane == '0) begin
                    drain_sel <= SEL_END;
                  end else begin
                    drain_sel   <= SEL_SIG;
                    drain_plane <= drain_plane - 1'b1;
                  end
                end
              endcase
            end
          end

          if (dist_valid && dist_ready) begin
            case (dist_sel)
              SEL_SIG: dist_sel <= SEL_REF;
              SEL_REF: dist_sel <= SEL_CLEAN;
              default: begin
                if (dist_plane == '0) begin
                  dist_active <= 1'b0;
                end else begin
                  dist_sel   <= SEL_SIG;
                  dist_plane <= dist_plane - 1'b1;
                end
              end
            endcase
          end

          if (!drain_active && !dist_active) begin
            state <= BLK_IDLE;
          end
        end

        default: state <= BLK_IDLE;
      endcase

      if (save_take && save_max > top) begin
        top <= save_max;
      end
    end
  end

  // summary scan pipeline and block configuration
  always_ff @(posedge clk) begin
    masks         <= plane_masks(next_plane, roi_shift);
    scan_stripe_q <= scan_stripe;
    scan_group_q  <= scan_group;
    scan_bank_q   <= scan_bank;
    if (block_start) begin
      band      <= blk.band;
      style     <= blk.style;
      width     <= blk.width;
      height    <= blk.height;
      row_shift <= blk.xcb - 3'd2;
      stripes   <= 8'((blk.height + 7'd3) >> 2);
      groups    <= 8'((blk.width + 7'd3) >> 2);
      roi_shift <= blk.roi_shift;
      planes    <= blk.mb + PLANE_W'(blk.roi_shift);
    end
  end

  assign zero_planes = planes - top;

endmodule
