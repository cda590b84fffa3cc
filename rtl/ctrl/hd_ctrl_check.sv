// =============================================================================
// hd_ctrl_check.sv
// Descriptor validation, tile bounds and slot layout
// =============================================================================

module hd_ctrl_check
  import hd_pkg::*;
  import hd_geom_pkg::*;
#(
    parameter int unsigned CB_MAX_LOG2 = CB_MAX_LOG2_DEF,
    parameter int unsigned LEVELS_MAX  = LEVELS_MAX_DEF
) (
    input logic clk,
    input logic rst_n,
    input logic cancel,

    input logic                 start,
    // Only the fields that validation needs are read
    /* verilator lint_off UNUSEDSIGNAL */
    input hd_job_t              job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    [ADDR_W-1:0] work_base,
    input logic    [      31:0] slot_size,
    input logic                 commit,

    output logic                    done,
    output hd_refusal_e             reason,
    output logic        [     15:0] tile_index,
    output hd_box_t                 tile,
    output logic        [BLOCK_W:0] blocks,
    output logic        [     23:0] coef_stride,
    output logic        [     23:0] code_stride,
    output logic        [     23:0] table_stride,
    output logic        [     31:0] code_offset,
    output logic        [     31:0] table_offset
);

  typedef enum logic [4:0] {
    CHK_IDLE,
    CHK_FIELDS,
    CHK_PRODUCT,
    CHK_PRODUCT_WAIT,
    CHK_TILE,
    CHK_TILE_SIZE,
    CHK_BANDS,
    CHK_BANDS_DRAIN,
    CHK_NODES,
    CHK_NODES_WAIT,
    CHK_LAYERS,
    CHK_PLAN,
    CHK_PLAN_AREA,
    CHK_AREA,
    CHK_AREA_WAIT,
    CHK_SLOT,
    CHK_DONE
  } check_state_e;

  check_state_e       state;
  logic         [2:0] step;

  // Keep the lowest failing code, so rules may be evaluated in any order and
  // the first broken rule of the table is the one reported.
  hd_refusal_e        verdict;
  hd_refusal_e        verdict_next;
  logic               fail_valid;
  hd_refusal_e        fail_code;

  localparam int unsigned RULES = int'(REF_STEP) + 1;

  function automatic hd_refusal_e lowest(input hd_refusal_e current, input hd_refusal_e code);
    if (current == REF_NONE || code < current) begin
      return code;
    end
    return current;
  endfunction

  // A step is skipped once the kept reason is at or below the last rule it
  // could break, so no step reads a field that an earlier rule refused.
  function automatic logic settled(input hd_refusal_e current, input hd_refusal_e last);
    return (current != REF_NONE) && (current <= last);
  endfunction

  // Rules found broken in one clock are kept as a vector and encoded once,
  // which avoids a long chain of comparisons.
  function automatic hd_refusal_e first_rule(input logic [RULES-1:0] broken);
    hd_refusal_e code;
    code = REF_NONE;
    for (int rule = RULES - 1; rule >= 1; rule--) begin
      if (broken[rule]) begin
        code = hd_refusal_e'(rule);
      end
    end
    return code;
  endfunction

  // ---------------------------------------------------------------------------
  // Field rules
  // ---------------------------------------------------------------------------

  logic [COMPS_MAX-1:0] comp_used;
  logic                 rct;
  logic [    RULES-1:0] field_broken;

  always_comb begin
    for (int c = 0; c < COMPS_MAX; c++) begin
      comp_used[c] = (3'(c) < job.ncomp);
    end
  end

  assign rct = job.mct && !job.comp[0].irreversible;

  always_comb begin
    logic [32:0] x_limit;
    logic [32:0] y_limit;
    field_broken = '0;
    x_limit    = 33'(job.xtosiz) + 33'(job.xtsiz);
    y_limit    = 33'(job.ytosiz) + 33'(job.ytsiz);
    if (job.ncomp == 3'd0 || job.ncomp > 3'(COMPS_MAX)) begin
      field_broken[int'(REF_COMPONENTS)] = 1'b1;
    end
    for (int c = 0; c < COMPS_MAX; c++) begin
      if (comp_used[c]) begin
        if (job.comp[c].precision == 5'd0 || job.comp[c].precision > 5'd16) begin
          field_broken[int'(REF_PRECISION)] = 1'b1;
        end
        if (job.comp[c].levels > 3'(LEVELS_MAX)) begin
          field_broken[int'(REF_LEVELS)] = 1'b1;
        end
        if (job.comp[c].xcb < 4'd2 || job.comp[c].xcb > 4'(CB_MAX_LOG2) ||
            job.comp[c].ycb < 4'd2 || job.comp[c].ycb > 4'(CB_MAX_LOG2) ||
            5'(job.comp[c].xcb) + 5'(job.comp[c].ycb) > 5'd12) begin
          field_broken[int'(REF_CBLK_SIZE)] = 1'b1;
        end
        if (job.comp[c].guard == 3'd0) begin
          field_broken[int'(REF_GUARD)] = 1'b1;
        end
        for (int r = 1; r <= LEVELS_LIMIT; r++) begin
          if (3'(r) <= job.comp[c].levels &&
              (job.comp[c].precincts[r][3:0] == 4'd0 || job.comp[c].precincts[r][7:4] == 4'd0)) begin
            field_broken[int'(REF_PRECINCT)] = 1'b1;
          end
        end
      end
    end
    if (job.xsiz <= job.xosiz || job.ysiz <= job.yosiz || job.xtosiz > job.xosiz ||
        job.ytosiz > job.yosiz || 33'(job.xosiz) >= x_limit || 33'(job.yosiz) >= y_limit ||
        job.tile_col >= job.tiles_x || job.tile_row >= job.tiles_y) begin
      field_broken[int'(REF_GEOMETRY)] = 1'b1;
    end
    if (job.mct && (job.ncomp < 3'd3 ||
        job.comp[1].precision != job.comp[0].precision ||
        job.comp[2].precision != job.comp[0].precision ||
        job.comp[1].is_signed != job.comp[0].is_signed ||
        job.comp[2].is_signed != job.comp[0].is_signed ||
        job.comp[1].irreversible != job.comp[0].irreversible ||
        job.comp[2].irreversible != job.comp[0].irreversible)) begin
      field_broken[int'(REF_MCT)] = 1'b1;
    end
    if (job.prog > PROG_CPRL || (job.tp_split && job.prog == PROG_PCRL)) begin
      field_broken[int'(REF_TILE_PARTS)] = 1'b1;
    end
    if (job.layers == 5'd0 || job.layers > 5'(LAYERS_MAX)) begin
      field_broken[int'(REF_LAYERS)] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequential products
  // ---------------------------------------------------------------------------

  logic        mul_start;
  logic [31:0] mul_a;
  logic [15:0] mul_b;
  logic        mul_busy;
  logic [47:0] mul_product;

  hd_ctrl_mul u_mul (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (mul_start),
      .multiplicand(mul_a),
      .multiplier  (mul_b),
      .busy        (mul_busy),
      .product     (mul_product)
  );

  // The tile index goes first, because every status entry carries it.
  localparam logic [2:0] PRODUCT_INDEX = 3'd0;
  localparam logic [2:0] PRODUCT_X_START = 3'd1;
  localparam logic [2:0] PRODUCT_Y_START = 3'd2;
  localparam logic [2:0] PRODUCT_X_SPAN = 3'd3;
  localparam logic [2:0] PRODUCT_Y_SPAN = 3'd4;
  localparam logic [2:0] PRODUCT_TABLE = 3'd5;
  localparam logic [2:0] PRODUCT_SLOT = 3'd6;

  logic [47:0] x_start;
  logic [47:0] y_start;
  logic [47:0] x_span;
  logic [47:0] y_span;
  logic [47:0] index_product;
  logic [31:0] entry_code;
  logic [31:0] entry_total;
  // The slot layout is far below 2^32 bytes once BLOCKS has passed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [47:0] table_product;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    mul_a = job.xtsiz;
    mul_b = job.tile_col;
    case (step)
      PRODUCT_INDEX: begin
        mul_a = 32'(job.tiles_x);
        mul_b = job.tile_row;
      end
      PRODUCT_X_START: begin
        mul_a = job.xtsiz;
        mul_b = job.tile_col;
      end
      PRODUCT_Y_START: begin
        mul_a = job.ytsiz;
        mul_b = job.tile_row;
      end
      PRODUCT_X_SPAN: begin
        mul_a = job.xtsiz;
        mul_b = job.tiles_x;
      end
      PRODUCT_Y_SPAN: begin
        mul_a = job.ytsiz;
        mul_b = job.tiles_y;
      end
      PRODUCT_TABLE: begin
        mul_a = entry_code;
        mul_b = 16'(blocks);
      end
      default: begin
        mul_a = entry_total;
        mul_b = 16'(blocks);
      end
    endcase
  end

  assign mul_start = (state == CHK_PRODUCT) || (state == CHK_AREA);

  // ---------------------------------------------------------------------------
  // Band walk
  // ---------------------------------------------------------------------------

  logic                      walk_last;
  logic                      pipe_busy;
  logic                      nodes_busy;
  logic                      plane_fail;
  logic                      step_fail;
  logic [         13:0]      block_sum;
  logic [          8:0]      p_max;
  logic [COMPS_MAX-1:0][6:0] comp_mb_max;
  logic [         15:0]      node_sum;

  hd_ctrl_bands u_bands (
      .clk         (clk),
      .rst_n       (rst_n),
      .job         (job),
      .tile        (tile),
      .rct         (rct),
      .clear       (state == CHK_TILE_SIZE),
      .walk_run    (state == CHK_BANDS),
      .node_restart(state == CHK_BANDS_DRAIN),
      .node_start  (state == CHK_NODES),
      .node_collect(state == CHK_NODES_WAIT),
      .walk_last   (walk_last),
      .pipe_busy   (pipe_busy),
      .nodes_busy  (nodes_busy),
      .plane_fail  (plane_fail),
      .step_fail   (step_fail),
      .block_sum   (block_sum),
      .p_max       (p_max),
      .comp_mb_max (comp_mb_max),
      .node_sum    (node_sum)
  );

  // ---------------------------------------------------------------------------
  // Layer budgets
  // ---------------------------------------------------------------------------

  logic [ 3:0] layer;
  logic [31:0] last_budget;
  logic        layer_last;

  assign layer_last = (layer == 4'(LAYERS_MAX - 1)) || (5'(layer) + 5'd1 >= job.layers);

  always_ff @(posedge clk) begin
    if (state != CHK_LAYERS) begin
      layer       <= '0;
      last_budget <= '0;
    end else begin
      layer <= layer + 4'd1;
      if (job.budget[layer] != '0) begin
        last_budget <= job.budget[layer];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot layout
  // ---------------------------------------------------------------------------

  logic [ 3:0] xcb_max;
  logic [ 3:0] ycb_max;
  logic [ 4:0] block_log2;
  logic [31:0] entry_coef;
  logic [31:0] entry_area;
  logic [31:0] entry_table;

  always_comb begin
    xcb_max = '0;
    ycb_max = '0;
    for (int c = 0; c < COMPS_MAX; c++) begin
      if (comp_used[c] && job.comp[c].xcb > xcb_max) begin
        xcb_max = job.comp[c].xcb;
      end
      if (comp_used[c] && job.comp[c].ycb > ycb_max) begin
        ycb_max = job.comp[c].ycb;
      end
    end
    block_log2 = 5'(xcb_max) + 5'(ycb_max);
  end

  // A = 16 * ceil((n (P + 2) 9 / 64 + 8 (3 P - 2) + 32) / 16), T = 16 + 16 ceil((3 P - 2) / 2)
  // The area sum takes two clocks to keep the adder chain short.
  logic [31:0] planes_term;
  logic [31:0] pass_bytes;

  always_ff @(posedge clk) begin
    if (state == CHK_PLAN) begin
      planes_term <= ((32'(p_max) + 32'd2) * 32'd9 << block_log2) >> 6;
      pass_bytes  <= 32'(p_max) * 32'd24 + 32'd31;
      entry_coef  <= 32'd4 << block_log2;
      entry_table <= 32'd16 + (((32'(p_max) * 32'd3 - 32'd1) >> 1) << 4);
    end
    if (state == CHK_PLAN_AREA) begin
      entry_area <= (planes_term + pass_bytes) & ~32'd15;
    end
  end

  assign entry_code  = entry_coef + entry_area;
  assign entry_total = entry_coef + entry_area + entry_table;

  // ---------------------------------------------------------------------------
  // Main header
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [7:0][31:0]          grid;
    logic [2:0]                ncomp;
    logic [COMPS_MAX-1:0][5:0] depth;
  } siz_t;

  siz_t main_siz;
  siz_t job_siz;
  logic main_valid;

  always_comb begin
    job_siz.grid = {
      job.ytosiz, job.xtosiz, job.ytsiz, job.xtsiz, job.yosiz, job.xosiz, job.ysiz, job.xsiz
    };
    job_siz.ncomp = job.ncomp;
    for (int c = 0; c < COMPS_MAX; c++) begin
      job_siz.depth[c] = comp_used[c] ? {job.comp[c].is_signed, job.comp[c].precision} : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      main_valid <= 1'b0;
    end else if (commit) begin
      main_valid <= job.first_tile ? !job.last_tile : main_valid && !job.last_tile;
    end
  end

  always_ff @(posedge clk) begin
    if (commit && job.first_tile) begin
      main_siz <= job_siz;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  logic [RULES-1:0] broken;
  logic             roi_broken;
  logic             magnitude_broken;

  always_comb begin
    roi_broken       = 1'b0;
    magnitude_broken = 1'b0;
    for (int c = 0; c < COMPS_MAX; c++) begin
      if (comp_used[c] && (job.comp[c].roi_shift > 8'(ROI_SHIFT_MAX) ||
          (job.comp[c].roi_shift != '0 && job.comp[c].roi_shift < 8'(comp_mb_max[c])))) begin
        roi_broken = 1'b1;
      end
      if (comp_used[c] && comp_mb_max[c] > 7'(MAG_W)) begin
        magnitude_broken = 1'b1;
      end
    end
  end

  always_comb begin
    broken = '0;
    case (state)
      CHK_FIELDS: broken = field_broken;
      CHK_TILE: begin
        broken[int'(REF_GEOMETRY)] = (x_span < 48'(job.xsiz - job.xtosiz)) ||
            (x_span - 48'(job.xtsiz) >= 48'(job.xsiz - job.xtosiz)) ||
            (y_span < 48'(job.ysiz - job.ytosiz)) ||
            (y_span - 48'(job.ytsiz) >= 48'(job.ysiz - job.ytosiz)) ||
            (index_product + 48'(job.tile_col) >= 48'hFFFF);
      end
      CHK_TILE_SIZE: begin
        broken[int'(REF_TILE_SIZE)] = (tile.x1 - tile.x0 > 32'(TILE_MAX)) ||
            (tile.y1 - tile.y0 > 32'(TILE_MAX));
      end
      CHK_LAYERS: begin
        broken[int'(REF_LAYERS)] = (job.budget[layer] != '0) && (job.budget[layer] < last_budget);
      end
      CHK_PLAN: begin
        broken[int'(REF_BLOCKS)] = (block_sum > 14'(BLOCKS_MAX));
        broken[int'(REF_NODES)] = (block_sum <= 14'(BLOCKS_MAX)) && (node_sum > 16'(NODES_MAX));
        broken[int'(REF_PLANES)] = (p_max > 9'(PLANES_MAX)) || magnitude_broken;
        broken[int'(REF_ROI_SHIFT)] = roi_broken;
        broken[int'(REF_NO_MAIN)] = !job.first_tile && !main_valid;
        broken[int'(REF_SIZ_CHANGE)] = !job.first_tile && main_valid && (job_siz != main_siz);
      end
      CHK_SLOT: begin
        broken[int'(REF_SLOT_SIZE)] = (slot_size == '0) || (mul_product > 48'(slot_size)) ||
            (34'(work_base) + 34'(slot_size) * 34'd3 > 34'h1_0000_0000);
      end
      default:    ;
    endcase
    broken[int'(REF_PLANES)] = broken[int'(REF_PLANES)] || plane_fail;
    broken[int'(REF_STEP)]   = step_fail;
  end

  assign fail_valid = (broken != '0);
  assign fail_code  = first_rule(broken);

  check_state_e after_product;
  check_state_e after_walk;

  always_comb begin
    if (step == PRODUCT_INDEX && settled(verdict_next, REF_GEOMETRY)) begin
      after_product = CHK_DONE;
    end else begin
      after_product = (step == PRODUCT_Y_SPAN) ? CHK_TILE : CHK_PRODUCT;
    end
  end

  assign after_walk = settled(verdict_next, REF_LAYERS) ? CHK_PLAN : CHK_LAYERS;

  always_ff @(posedge clk) begin
    if (!rst_n || cancel) begin
      state <= CHK_IDLE;
      step  <= '0;
    end else begin
      case (state)
        CHK_IDLE: begin
          if (start) begin
            state <= CHK_FIELDS;
          end
        end
        CHK_FIELDS: begin
          step  <= PRODUCT_INDEX;
          state <= CHK_PRODUCT;
        end
        CHK_PRODUCT: state <= CHK_PRODUCT_WAIT;
        CHK_PRODUCT_WAIT: begin
          if (!mul_busy) begin
            step  <= step + 3'd1;
            state <= after_product;
          end
        end
        CHK_TILE: state <= settled(verdict_next, REF_GEOMETRY) ? CHK_DONE : CHK_TILE_SIZE;
        CHK_TILE_SIZE: state <= settled(verdict_next, REF_PRECINCT) ? CHK_DONE : CHK_BANDS;
        CHK_BANDS: begin
          if (walk_last) begin
            state <= CHK_BANDS_DRAIN;
          end
        end
        CHK_BANDS_DRAIN: begin
          // Nodes only matter once the block count is within its limit.
          if (!pipe_busy) begin
            state <= (block_sum > 14'(BLOCKS_MAX)) ? after_walk : CHK_NODES;
          end
        end
        CHK_NODES: state <= CHK_NODES_WAIT;
        CHK_NODES_WAIT: begin
          if (!nodes_busy) begin
            state <= walk_last ? after_walk : CHK_NODES;
          end
        end
        CHK_LAYERS: begin
          if (layer_last) begin
            state <= CHK_PLAN;
          end
        end
        CHK_PLAN: state <= settled(verdict_next, REF_SLOT_SIZE) ? CHK_DONE : CHK_PLAN_AREA;
        CHK_PLAN_AREA: begin
          step  <= PRODUCT_TABLE;
          state <= CHK_AREA;
        end
        CHK_AREA: state <= CHK_AREA_WAIT;
        CHK_AREA_WAIT: begin
          if (!mul_busy) begin
            step  <= step + 3'd1;
            state <= (step == PRODUCT_SLOT) ? CHK_SLOT : CHK_AREA;
          end
        end
        CHK_SLOT: state <= CHK_DONE;
        default: begin
          if (start) begin
            state <= CHK_FIELDS;
          end
        end
      endcase
    end
  end

  // Product results
  always_ff @(posedge clk) begin
    if (state == CHK_PRODUCT_WAIT && !mul_busy) begin
      case (step)
        PRODUCT_INDEX: begin
          index_product <= mul_product;
          tile_index    <= 16'(mul_product + 48'(job.tile_col));
        end
        PRODUCT_X_START: x_start <= 48'(job.xtosiz) + mul_product;
        PRODUCT_Y_START: y_start <= 48'(job.ytosiz) + mul_product;
        PRODUCT_X_SPAN:  x_span <= mul_product;
        default:         y_span <= mul_product;
      endcase
    end
    if (state == CHK_AREA_WAIT && !mul_busy && step == PRODUCT_TABLE) begin
      table_product <= mul_product;
    end
  end

  // Tile bounds, clamped to the image
  always_ff @(posedge clk) begin
    if (state == CHK_TILE) begin
      tile.x0 <= (x_start > 48'(job.xosiz)) ? x_start[31:0] : job.xosiz;
      tile.y0 <= (y_start > 48'(job.yosiz)) ? y_start[31:0] : job.yosiz;
      tile.x1    <= (x_start + 48'(job.xtsiz) < 48'(job.xsiz)) ? 32'(x_start + 48'(job.xtsiz)) :
          job.xsiz;
      tile.y1    <= (y_start + 48'(job.ytsiz) < 48'(job.ysiz)) ? 32'(y_start + 48'(job.ytsiz)) :
          job.ysiz;
    end
  end

  assign verdict_next = fail_valid ? lowest(verdict, fail_code) : verdict;

  always_ff @(posedge clk) begin
    if (state == CHK_IDLE || (state == CHK_DONE && start)) begin
      verdict <= REF_NONE;
    end else begin
      verdict <= verdict_next;
    end
  end

  assign done         = (state == CHK_DONE);
  assign reason       = verdict;

  // ---------------------------------------------------------------------------
  // Layout outputs
  // ---------------------------------------------------------------------------

  assign blocks       = block_sum[BLOCK_W:0];
  assign coef_stride  = entry_coef[23:0];
  assign code_stride  = entry_area[23:0];
  assign table_stride = entry_table[23:0];
  assign code_offset  = 32'(block_sum) << (block_log2 + 5'd2);
  assign table_offset = table_product[31:0];

endmodule
