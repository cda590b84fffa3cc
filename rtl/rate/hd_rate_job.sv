// =============================================================================
// hd_rate_job.sv
// Tile job sequencing and tile-parts of the rate stage
// =============================================================================

module hd_rate_job
  import hd_pkg::*;
  import hd_t2_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   flush,
           hd_job_if.unit                          job,
           hd_done_if.unit                         done,
    // job in hand
    output hd_token_t                              tok,
    output hd_job_t                                job_q,
    output hd_slot_layout_t                        layout_q,
    output logic            [LAYERS_MAX-1:0]       budgeted,
    output logic            [LAYERS_MAX-1:0]       searched,
    output logic                                   part_per_layer,
    output logic                                   tile_start,
    output logic                                   idle,
    // loading and the layout walk
    output logic                                   load_start,
    input  logic                                   load_busy,
    input  logic                                   streamed,
    output logic                                   streamed_q,
    output logic                                   walk_tile,
    input  logic                                   walk_go,
    input  logic                                   walk_busy,
    // layer sequence
    output logic                                   ctrl_start,
    input  logic                                   ctrl_busy,
    input  logic                                   impossible,
    input  logic            [          31:0]       packet_total,
    // tile-part bins, fill records and the allocation offer
    input  logic            [ PARTS_MAX-1:0]       committed_bins,
    output logic                                   compact,
    output logic            [     BIN_W-1:0]       compact_bin,
    output logic                                   records_offer,
    input  logic                                   records_drained,
    output logic                                   offer,
    input  logic                                   offer_ready,
    output logic            [    PART_W-1:0]       parts,
    output logic            [           7:0]       flags
);

  localparam int unsigned LAYER_W = $clog2(LAYERS_MAX);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_LOAD,
    ST_ALLOCATE,
    ST_PARTS,
    ST_RECORDS,
    ST_OFFER,
    ST_DONE
  } state_e;

  state_e                  state;
  logic                    walk_started;

  // ---------------------------------------------------------------------------
  // Budgeted layers
  // ---------------------------------------------------------------------------

  // A layer is searched when it or a later layer has a budget. Later layers
  // take every pass.
  logic   [LAYERS_MAX-1:0] job_budgeted;
  logic   [LAYERS_MAX-1:0] job_searched;

  always_comb begin
    for (int l = 0; l < int'(LAYERS_MAX); l++) begin
      job_budgeted[l] = (l < int'(job.job.layers)) && (job.job.budget[l] != '0);
    end
    job_searched[LAYERS_MAX-1] = job_budgeted[LAYERS_MAX-1];
    for (int l = int'(LAYERS_MAX) - 2; l >= 0; l--) begin
      job_searched[l] = job_budgeted[l] || job_searched[l+1];
    end
  end

  assign job.ready = state == ST_IDLE;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  logic              load_seen;
  logic              walk_seen;
  logic [PART_W-1:0] bin_scan;

  // The walk's geometry, node clear and layout start with the load, and the
  // layer sequence waits for both.
  assign load_start = state == ST_LOAD && !load_seen;
  assign walk_tile  = state == ST_LOAD && !walk_busy && !walk_started;
  assign ctrl_start = state == ST_LOAD && load_seen && !load_busy && walk_seen && !walk_busy;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state          <= ST_IDLE;
      tok            <= '0;
      job_q          <= '0;
      layout_q       <= '0;
      budgeted       <= '0;
      searched       <= '0;
      part_per_layer <= 1'b0;
      walk_started   <= 1'b0;
      load_seen      <= 1'b0;
      walk_seen      <= 1'b0;
      streamed_q     <= 1'b0;
      parts          <= '0;
      bin_scan       <= '0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (job.valid) begin
            tok            <= job.tok;
            job_q          <= job.job;
            layout_q       <= job.layout;
            budgeted       <= job_budgeted;
            searched       <= job_searched;
            part_per_layer <= job.job.tp_split && (job.job.prog == PROG_LRCP);
            walk_started   <= 1'b0;
            load_seen      <= 1'b0;
            walk_seen      <= 1'b0;
            state          <= ST_LOAD;
          end
        end

        // pass tables, tag-tree clear and zero bit-planes of the tile
        ST_LOAD: begin
          load_seen <= 1'b1;
          if (walk_go) begin
            walk_started <= 1'b1;
          end
          if (walk_busy) begin
            walk_seen <= 1'b1;
          end
          if (ctrl_start) begin
            streamed_q <= streamed;
            state      <= ST_ALLOCATE;
          end
        end

        ST_ALLOCATE: begin
          if (!ctrl_busy) begin
            parts      <= '0;
            bin_scan   <= '0;
            state      <= ST_PARTS;
          end
        end

        // used bins in order become the tile-parts, moved in the tally
        ST_PARTS: begin
          if (committed_bins[bin_scan[LAYER_W-1:0]]) begin
            parts <= parts + 1'b1;
          end
          bin_scan <= bin_scan + 1'b1;
          if (bin_scan == PART_W'(PARTS_MAX - 1)) begin
            state <= ST_RECORDS;
          end
        end

        ST_RECORDS: begin
          if (records_drained) begin
            state <= ST_OFFER;
          end
        end

        ST_OFFER: begin
          if (offer_ready) begin
            state <= ST_DONE;
          end
        end

        ST_DONE: begin
          if (done.ready) begin
            state <= ST_IDLE;
          end
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Allocation and completion
  // ---------------------------------------------------------------------------

  always_comb begin
    flags                         = '0;
    flags[FLAG_BUDGET_IMPOSSIBLE] = impossible;
  end

  assign compact           = state == ST_PARTS;
  assign compact_bin       = bin_scan[BIN_W-1:0];
  assign tile_start        = state == ST_LOAD;
  assign idle              = state == ST_IDLE;
  assign records_offer     = state == ST_RECORDS;
  assign offer             = state == ST_OFFER;

  assign done.valid        = state == ST_DONE;
  assign done.tok          = tok;
  assign done.result.code  = RES_OK;
  assign done.result.flags = flags;
  assign done.result.bytes = packet_total;

endmodule
