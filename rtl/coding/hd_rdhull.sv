// =============================================================================
// hd_rdhull.sv
// Pass distortion, log slopes, convex hull and pass table
// =============================================================================

module hd_rdhull
  import hd_pkg::*;
  import hd_mq_pkg::*;
  import hd_dist_tables_pkg::*;
#(
    parameter int unsigned DEPTH = PASSES_MAX
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // block start, taken only while ready is high
    output logic                      ready,
    input  logic                      start,
    input  logic        [BLOCK_W-1:0] index,
    input  logic signed [ LOGW_W-1:0] log_weight,

    input logic               zero_planes_valid,
    input logic [PLANE_W-1:0] zero_planes,

    // The pass number and kind of a report and the pass count of a length are
    // not needed here. The checker compares the pass numbers.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     dist_valid,
    output logic     dist_ready,
    input  hd_dist_t dist_data,

    input  logic       len_valid,
    output logic       len_ready,
    input  hd_mq_len_t len,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic           table_valid,
    input  logic           table_ready,
    output hd_table_line_t table_line,

    // totals of the table being sent, valid with its last line
    output logic [PASS_W-1:0] passes,
    output logic [ LEN_W-1:0] length,
    output logic              overflow
);

  localparam int unsigned D_W = 88;
  localparam int unsigned DELTA_W = D_W + 1;
  localparam int unsigned LOG_W = 18;
  localparam int unsigned ENTRY_W = $bits(hd_pass_entry_t);
  localparam int unsigned RAM_AW = $clog2(DEPTH);
  localparam int unsigned TABLES = 2;
  localparam int signed SLOPE_OFFSET = 16384 - 3328;
  localparam logic [SLOPE_W-1:0] SLOPE_MAX = '1;
  localparam logic signed [LOG_W+1:0] SLOPE_HIGH = (LOG_W + 2)'(65535);
  localparam logic signed [LOG_W+1:0] SLOPE_LOW = (LOG_W + 2)'(1);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_FETCH,
    ST_ADD,
    ST_DIFF,
    ST_LOG,
    ST_SLOPE,
    ST_DECIDE,
    ST_POP,
    ST_WALK,
    ST_MARK,
    ST_TOP
  } state_e;

  typedef enum logic [2:0] {
    SEND_IDLE,
    SEND_SUMMARY,
    SEND_LOW,
    SEND_HIGH,
    SEND_LINE
  } send_e;

  typedef struct packed {
    logic [PASS_W-1:0]  pass;
    logic [SLOPE_W-1:0] slope;
    logic [LEN_W-1:0]   length;
    logic [D_W-1:0]     distortion;
  } hull_point_t;

  // Pass table entry as kept in a table buffer
  typedef struct packed {
    logic [SLOPE_W-1:0] slope;
    logic               hull;
    logic               term;
    logic [LEN_W-1:0]   length;
  } table_word_t;

  localparam int unsigned WORD_W = $bits(table_word_t);

  typedef struct packed {
    logic [BLOCK_W-1:0] index;
    logic [PASS_W-1:0]  hull_points;
    logic [LEN_W-1:0]   length;
    logic               overflow;
    logic [PLANE_W-1:0] zero_planes;
    logic [PASS_W-1:0]  passes;
  } table_head_t;

  typedef struct packed {
    logic [PLANE_W-1:0] plane;
    logic [DIST_W-1:0]  sum;
  } dist_word_t;

  // The hull stack and the distortion reports share one RAM word, the stack
  // point and the report of one pass index side by side.
  typedef struct packed {
    hull_point_t point;
    dist_word_t  report;
  } hull_word_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------

  state_e                           state;
  logic                             open;
  logic                             take;
  logic                             take_kept;
  logic            [      PASS_W:0] dist_count;
  logic                             len_dropped;
  logic                             len_term;
  logic                             dist_rd_en;
  logic                             dist_wr_en;
  dist_word_t                       dist_rd_data;
  dist_word_t                       dist_wr_data;
  logic            [       D_W-1:0] dist_acc;
  logic            [       D_W-1:0] dist_pass;
  logic            [       D_W-1:0] dist_pass_q;
  logic            [       D_W-1:0] dist_new;
  logic signed     [    DIST_W-1:0] pass_sum;
  logic            [    PASS_W-1:0] pass_index;
  logic            [   PLANE_W-1:0] zero_planes_q;
  logic                             overflow_q;
  logic            [     LEN_W-1:0] final_length;

  // candidate point and hull top
  logic            [    PASS_W-1:0] cand_pass;
  logic            [     LEN_W-1:0] cand_length;
  logic            [   DELTA_W-1:0] dist_operand;
  /* verilator lint_off UNUSEDSIGNAL */
  // bit 0 only produces the carry in
  logic            [     DELTA_W:0] dist_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [   DELTA_W-1:0] dist_gap;
  logic                             dist_above;
  logic                             top_valid;
  hull_point_t                      top;
  logic            [      RAM_AW:0] stack_size;
  logic            [   DELTA_W-1:0] delta_dist;
  logic            [     LEN_W-1:0] length_gap;
  logic            [   DELTA_W-1:0] log_in;
  logic            [     LOG_W-1:0] log_value;
  logic            [     LOG_W-1:0] log_dist_q;
  logic            [     LOG_W-1:0] log_length_q;
  logic                             same_length;
  logic signed     [     LOG_W+1:0] slope_raw;
  logic            [   SLOPE_W-1:0] slope;
  logic            [   SLOPE_W-1:0] slope_q;
  logic            [      RAM_AW:0] walk_hull;

  // stack and distortion memory
  logic                             stack_rd_en;
  logic            [    RAM_AW-1:0] stack_rd_addr;
  hull_point_t                      stack_rd_data;
  logic                             stack_wr_en;
  logic            [    RAM_AW-1:0] stack_wr_addr;
  logic                             stack_busy;
  logic                             hull_en;
  logic                             hull_we;
  logic            [    RAM_AW-1:0] hull_addr;
  hull_word_t                       hull_wdata;
  hull_word_t                       hull_wmask;
  hull_word_t                       hull_rdata;

  // table buffers
  logic                             fill_sel;
  logic                             send_sel;
  logic            [    TABLES-1:0] table_full;
  table_head_t                      head          [TABLES];
  logic                             fill_we;
  logic            [    RAM_AW-1:0] fill_addr;
  table_word_t                      fill_word;
  table_word_t                      fill_mask;
  logic            [    TABLES-1:0] buf_en;
  logic            [    TABLES-1:0] buf_we;
  logic            [    RAM_AW-1:0] buf_addr      [TABLES];
  table_word_t                      buf_rdata     [TABLES];
  table_word_t                      send_word;

  // table send
  send_e                            send;
  table_head_t                      send_head;
  logic            [    PASS_W-1:0] send_pass;
  logic            [    RAM_AW-1:0] send_addr;
  logic                             send_rd_en;
  logic                             send_has_high;
  table_word_t                      low_word;
  logic            [AXI_DATA_W-1:0] line_data;
  logic            [AXI_STRB_W-1:0] line_strb;
  logic                             line_last;
  hd_blk_summary_t                  summary;

  // ---------------------------------------------------------------------------
  // Leading one and Q8 logarithm
  // ---------------------------------------------------------------------------

  function automatic logic [LOG_W-1:0] log2q8(input logic [DELTA_W-1:0] value);
    logic [6:0] lead;
    logic [7:0] fraction;
    lead = '0;
    for (int bit_index = 0; bit_index < DELTA_W; bit_index++) begin
      if (value[bit_index]) begin
        lead = 7'(bit_index);
      end
    end
    fraction = 8'((value << (7'(DELTA_W - 1) - lead)) >> (DELTA_W - 9));
    return LOG_W'({lead, 8'h00}) + LOG_W'(LT[fraction]);
  endfunction

  function automatic hd_pass_entry_t expand(input table_word_t word);
    hd_pass_entry_t entry;
    entry        = '0;
    entry.slope  = word.slope;
    entry.hull   = word.hull;
    entry.term   = word.term;
    entry.length = word.length;
    return entry;
  endfunction

  // ---------------------------------------------------------------------------
  // Block start
  // ---------------------------------------------------------------------------

  // A block needs a free table buffer from its start, because its pass
  // entries are written there as the lengths arrive.
  assign ready = (state == ST_IDLE) && !open && !start && !table_full[fill_sel];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      open <= 1'b0;
    end else if (start) begin
      open <= 1'b1;
    end else if (take && len.last) begin
      open <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Pass intake
  // ---------------------------------------------------------------------------

  // Distortion reports are stored as they come, because the bit-plane coder
  // runs passes ahead of the lengths that the MQ coder can settle. A length
  // is taken once the report of its pass is in. A report waits while the hull
  // reads or writes the stack, and a length waits while a report is written,
  // because both share the one-port RAM.
  assign stack_busy = (state == ST_DECIDE) || (state == ST_WALK);
  assign dist_ready = !stack_busy;
  assign dist_wr_en = dist_valid && dist_ready;
  assign dist_wr_data.plane = dist_data.scale[PLANE_W-1:0];
  assign dist_wr_data.sum = dist_data.sum;
  assign len_ready          = (state == ST_IDLE) && open && !start && !dist_valid &&
      (len.last || (dist_count > (PASS_W + 1)'(len.pass.pass)));
  assign take = len_valid && len_ready;
  assign dist_rd_en = take && !len.last;
  assign take_kept = (state == ST_FETCH) && !len_dropped;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      dist_count <= '0;
    end else if (dist_wr_en) begin
      dist_count <= dist_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      len_dropped <= len.dropped;
      len_term    <= len.pass.term;
    end
  end

  // Refinement sums can be negative, so the sum is sign-extended before the
  // plane weight 4^q is applied.
  assign pass_sum  = dist_rd_data.sum;
  assign dist_pass = D_W'(pass_sum) << {dist_rd_data.plane, 1'b0};

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      zero_planes_q <= '0;
    end else if (zero_planes_valid) begin
      zero_planes_q <= zero_planes;
    end
  end

  // ---------------------------------------------------------------------------
  // Hull update
  // ---------------------------------------------------------------------------

  // One logarithm serves both gaps: the length gap as it is formed and the
  // registered distortion gap a clock later.
  assign length_gap = cand_length - (top_valid ? top.length : '0);
  assign log_in = (state == ST_DIFF) ? DELTA_W'(length_gap) : delta_dist;
  assign log_value = log2q8(log_in);
  assign slope_raw = $signed(
      {2'b00, log_dist_q}
  ) - $signed(
      {2'b00, log_length_q}
  ) + (LOG_W + 2)'(SLOPE_OFFSET) + (LOG_W + 2)'(log_weight);

  always_comb begin
    if (same_length || slope_raw > SLOPE_HIGH) begin
      slope = SLOPE_MAX;
    end else if (slope_raw < SLOPE_LOW) begin
      slope = SLOPE_W'(1);
    end else begin
      slope = SLOPE_W'(slope_raw);
    end
  end

  assign stack_wr_en   = (state == ST_DECIDE) && !(top_valid && slope_q >= top.slope) && top_valid;
  assign stack_wr_addr = RAM_AW'(stack_size);

  always_comb begin
    stack_rd_en   = 1'b0;
    stack_rd_addr = RAM_AW'(stack_size - 1'b1);
    if (state == ST_DECIDE && top_valid && slope_q >= top.slope && stack_size != '0) begin
      stack_rd_en = 1'b1;
    end
    if (state == ST_WALK) begin
      stack_rd_en   = (walk_hull < stack_size);
      stack_rd_addr = RAM_AW'(walk_hull);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state      <= ST_IDLE;
      top_valid  <= 1'b0;
      stack_size <= '0;
      dist_acc   <= '0;
      pass_index <= '0;
      walk_hull  <= '0;
      overflow_q <= 1'b0;
      fill_sel   <= 1'b0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (start) begin
            top_valid  <= 1'b0;
            stack_size <= '0;
            dist_acc   <= '0;
            pass_index <= '0;
          end else if (take && len.last) begin
            overflow_q <= len.overflow;
            walk_hull  <= '0;
            state      <= ST_WALK;
          end else if (take) begin
            state <= ST_FETCH;
          end
        end
        ST_FETCH: begin
          state <= ST_IDLE;
          if (take_kept) begin
            pass_index <= pass_index + 1'b1;
            state      <= ST_ADD;
          end
        end
        ST_ADD: begin
          dist_acc <= dist_new;
          state    <= ST_DIFF;
        end
        ST_DIFF:  state <= dist_above ? ST_LOG : ST_IDLE;
        ST_LOG:   state <= ST_SLOPE;
        ST_SLOPE: state <= ST_DECIDE;
        ST_DECIDE: begin
          if (top_valid && slope_q >= top.slope) begin
            // the top point falls off the hull
            if (stack_size == '0) begin
              top_valid <= 1'b0;
              state     <= ST_DIFF;
            end else begin
              stack_size <= stack_size - 1'b1;
              state      <= ST_POP;
            end
          end else begin
            if (top_valid) begin
              stack_size <= stack_size + 1'b1;
            end
            top_valid      <= 1'b1;
            top.pass       <= cand_pass;
            top.slope      <= slope_q;
            top.length     <= cand_length;
            top.distortion <= dist_acc;
            state          <= ST_IDLE;
          end
        end
        ST_POP: begin
          top   <= stack_rd_data;
          state <= ST_DIFF;
        end
        ST_WALK: begin
          state <= (walk_hull < stack_size) ? ST_MARK : ST_TOP;
        end
        ST_MARK: begin
          walk_hull <= walk_hull + 1'b1;
          state     <= ST_WALK;
        end
        default: begin
          fill_sel <= !fill_sel;
          state    <= ST_IDLE;
        end
      endcase
    end
  end

  // One adder takes the weighted sum into the accumulator, then the gap from
  // the hull top as the accumulator plus the top's complement and a carry in
  // below the lowest bit. The candidate is the accumulated distortion from the
  // add on, so the gap also decides whether the pass is a hull candidate.
  assign dist_operand = (state == ST_ADD) ? DELTA_W'(dist_pass_q) :
      ~DELTA_W'(top_valid ? top.distortion : '0);
  assign dist_sum = {1'b0, dist_acc, 1'b1} + {dist_operand, state != ST_ADD};
  assign dist_new = dist_sum[D_W:1];
  assign dist_gap = dist_sum[DELTA_W:1];
  assign dist_above = !dist_gap[DELTA_W-1] && (dist_gap != '0);

  // candidate and slope pipeline
  always_ff @(posedge clk) begin
    if (take) begin
      cand_length <= len.pass.length;
    end
    if (take_kept) begin
      cand_pass <= pass_index;
    end
    if (state == ST_DIFF) begin
      same_length  <= cand_length == (top_valid ? top.length : '0);
      log_length_q <= log_value;
    end
    if (take && len.last) begin
      final_length <= len.pass.length;
    end
  end

  // Each pipeline register is read only in the state after the one that
  // loads it, so it is loaded in every clock. The weighted sum is registered
  // ahead of the add, to keep the distortion memory read off the accumulate
  // path.
  always_ff @(posedge clk) begin
    dist_pass_q <= dist_pass;
    delta_dist  <= dist_gap;
    log_dist_q  <= log_value;
    slope_q     <= slope;
  end

  // ---------------------------------------------------------------------------
  // Table buffers
  // ---------------------------------------------------------------------------

  // Every kept pass enters the block's buffer with its length and segment
  // flag. At block end the hull points, which are the stack and the top in
  // pass order, get their flag and slope by a masked write.
  always_comb begin
    fill_we   = 1'b0;
    fill_addr = RAM_AW'(pass_index);
    fill_word = '0;
    fill_mask = '1;
    if (take_kept) begin
      fill_we          = 1'b1;
      fill_word.term   = len_term;
      fill_word.length = cand_length;
    end else if (state == ST_MARK || (state == ST_TOP && top_valid)) begin
      fill_we         = 1'b1;
      fill_addr       = RAM_AW'((state == ST_MARK) ? stack_rd_data.pass : top.pass);
      fill_word.hull  = 1'b1;
      fill_word.slope = (state == ST_MARK) ? stack_rd_data.slope : top.slope;
      fill_mask       = '0;
      fill_mask.hull  = 1'b1;
      fill_mask.slope = '1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      table_full <= '0;
    end else begin
      for (int t = 0; t < TABLES; t++) begin
        if (state == ST_TOP && fill_sel == t[0]) begin
          table_full[t] <= 1'b1;
        end else if (table_valid && table_ready && line_last && send_sel == t[0]) begin
          table_full[t] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_TOP) begin
      head[fill_sel].index       <= index;
      head[fill_sel].hull_points <= PASS_W'(stack_size) + PASS_W'(top_valid);
      head[fill_sel].length      <= final_length;
      head[fill_sel].overflow    <= overflow_q;
      head[fill_sel].zero_planes <= zero_planes_q;
      head[fill_sel].passes      <= pass_index;
    end
  end

  // A buffer is written only while it is being filled and read only while it
  // is being sent, so the two never meet on one buffer.
  for (genvar t = 0; t < TABLES; t++) begin : g_table
    assign buf_we[t]   = fill_we && (fill_sel == t[0]);
    assign buf_en[t]   = buf_we[t] || (send_rd_en && send_sel == t[0]);
    assign buf_addr[t] = buf_we[t] ? fill_addr : send_addr;

    hd_ram_1p #(
        .WIDTH(WORD_W),
        .DEPTH(DEPTH)
    ) u_table (
        .clk  (clk),
        .en   (buf_en[t]),
        .we   (buf_we[t]),
        .addr (buf_addr[t]),
        .wdata(fill_word),
        .wmask(fill_mask),
        .rdata(buf_rdata[t])
    );
  end

  // ---------------------------------------------------------------------------
  // Table send
  // ---------------------------------------------------------------------------

  // One summary line, then the kept passes two to a line with the lower pass
  // in the lower half. A final line with one pass has strobes on its lower
  // eight bytes only.
  assign send_head     = head[send_sel];
  assign send_word     = buf_rdata[send_sel];
  assign send_has_high = (send_pass + 1'b1) < send_head.passes;
  assign send_rd_en    = (send == SEND_LOW) || (send == SEND_HIGH && send_has_high);
  assign send_addr     = RAM_AW'(send_pass) + RAM_AW'(send == SEND_HIGH);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      send      <= SEND_IDLE;
      send_sel  <= 1'b0;
      send_pass <= '0;
    end else begin
      case (send)
        SEND_IDLE: begin
          if (table_full[send_sel]) begin
            send_pass <= '0;
            send      <= SEND_SUMMARY;
          end
        end
        SEND_SUMMARY: begin
          if (table_ready) begin
            if (line_last) begin
              send_sel <= !send_sel;
              send     <= SEND_IDLE;
            end else begin
              send <= SEND_LOW;
            end
          end
        end
        SEND_LOW:  send <= SEND_HIGH;
        SEND_HIGH: send <= SEND_LINE;
        default: begin
          if (table_ready) begin
            send_pass <= send_pass + PASS_W'(2);
            if (line_last) begin
              send_sel <= !send_sel;
              send     <= SEND_IDLE;
            end else begin
              send <= SEND_LOW;
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (send == SEND_HIGH) begin
      low_word <= send_word;
    end
  end

  // A line is formed from the buffer output, which holds the higher pass
  // until the line is taken, because the buffer being sent is neither read
  // nor written in between.
  always_comb begin
    line_data              = '0;
    line_data[ENTRY_W-1:0] = expand(low_word);
    line_strb              = AXI_STRB_W'(16'h00ff);
    if (send_has_high) begin
      line_data[AXI_DATA_W-1:ENTRY_W] = expand(send_word);
      line_strb                       = '1;
    end
  end

  always_comb begin
    summary             = '0;
    summary.index       = 32'(send_head.index);
    summary.hull_points = 32'(send_head.hull_points);
    summary.length      = 32'(send_head.length);
    summary.flags       = {7'd0, send_head.overflow};
    summary.zero_planes = 8'(send_head.zero_planes);
    summary.passes      = send_head.passes;
  end

  assign line_last = (send == SEND_SUMMARY) ? (send_head.passes == '0) :
      ((send_pass + PASS_W'(2)) >= send_head.passes);

  assign table_valid = (send == SEND_SUMMARY) || (send == SEND_LINE);
  assign table_line.data = (send == SEND_SUMMARY) ? AXI_DATA_W'(summary) : line_data;
  assign table_line.strb = (send == SEND_SUMMARY) ? '1 : line_strb;
  assign table_line.last = line_last;

  assign passes = send_head.passes;
  assign length = send_head.length;
  assign overflow = send_head.overflow;

  // ---------------------------------------------------------------------------
  // Stack and distortion memory
  // ---------------------------------------------------------------------------

  // The hull states, a report write and a length take never meet in one
  // clock, so a read always returns the word that its user asked for.
  always_comb begin
    hull_en           = stack_rd_en || stack_wr_en || dist_rd_en || dist_wr_en;
    hull_we           = stack_wr_en || dist_wr_en;
    hull_addr         = stack_rd_addr;
    hull_wdata        = '0;
    hull_wmask        = '0;
    hull_wdata.point  = top;
    hull_wdata.report = dist_wr_data;
    if (stack_wr_en) begin
      hull_addr        = stack_wr_addr;
      hull_wmask.point = '1;
    end else if (dist_wr_en) begin
      hull_addr         = RAM_AW'(dist_count);
      hull_wmask.report = '1;
    end else if (dist_rd_en) begin
      hull_addr = RAM_AW'(len.pass.pass);
    end
  end

  assign stack_rd_data = hull_rdata.point;
  assign dist_rd_data  = hull_rdata.report;

  hd_ram_1p #(
      .WIDTH($bits(hull_word_t)),
      .DEPTH(DEPTH)
  ) u_hull (
      .clk  (clk),
      .en   (hull_en),
      .we   (hull_we),
      .addr (hull_addr),
      .wdata(hull_wdata),
      .wmask(hull_wmask),
      .rdata(hull_rdata)
  );

endmodule
