// =============================================================================
// hd_rate.sv
// Rate stage: layer thresholds and fill choices by exact dry runs
// =============================================================================

module hd_rate
  import hd_pkg::*;
  import hd_t2_pkg::*;
  import hd_rate_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               flush,
          hd_job_if.unit      job,
          hd_axi_rd_if.client axi,
          hd_alloc_if.src     alloc,
          hd_done_if.unit     done
);

  hd_token_t                        tok;
  hd_job_t                          job_q;
  hd_slot_layout_t                  layout_q;
  logic            [LAYERS_MAX-1:0] budgeted;
  logic            [LAYERS_MAX-1:0] searched;
  logic                             part_per_layer;
  logic                             tile_start;
  logic                             idle;

  // ---------------------------------------------------------------------------
  // Reader
  // ---------------------------------------------------------------------------

  logic                  req_valid;
  logic                  req_ready;
  logic [    ADDR_W-1:0] req_addr;
  logic [     LEN_W-1:0] req_bytes;
  logic                  beat_valid;
  logic                  beat_ready;
  logic [AXI_DATA_W-1:0] beat_data;
  logic [           3:0] beat_lo;
  logic [           4:0] beat_count;
  logic                  beat_last;

  // The beats wait in a macro. Eight bursts of 16 beats, the most port B
  // keeps open for a client, need 128 words, and 256 fill the same macros.
  hd_t2_fetch #(
      .DEPTH(256),
      .RAM  (1'b1)
  ) u_fetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_addr (req_addr),
      .req_bytes(req_bytes),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data (beat_data),
      .out_lo   (beat_lo),
      .out_count(beat_count),
      .out_last (beat_last),
      .axi      (axi)
  );

  // ---------------------------------------------------------------------------
  // Pass tables into the block records and the pass cache
  // ---------------------------------------------------------------------------

  logic                     load_start;
  logic                     load_busy;
  logic                     streamed;
  logic                     streamed_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  CACHE_W:0]       total_passes;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     info_valid;
  logic [BLOCK_W-1:0]       info_k;
  logic [ PASS_W-1:0]       info_passes;
  logic [PLANE_W-1:0]       info_zero_planes;
  logic [  CACHE_W:0]       info_base;
  logic [        1:0]       cache_wr_en;
  logic [CACHE_W-1:0]       cache_wr_index;
  logic [        1:0][63:0] cache_wr_data;
  logic                     load_req_valid;
  logic [ ADDR_W-1:0]       load_req_addr;
  logic [  LEN_W-1:0]       load_req_bytes;
  logic                     load_beat_ready;

  hd_rate_load #(
      .ENTRIES(CACHE_ENTRIES)
  ) u_load (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .start           (load_start),
      .layout          (layout_q),
      .busy            (load_busy),
      .streamed        (streamed),
      .total_passes    (total_passes),
      .info_valid      (info_valid),
      .info_k          (info_k),
      .info_passes     (info_passes),
      .info_zero_planes(info_zero_planes),
      .info_base       (info_base),
      .cache_wr_en     (cache_wr_en),
      .cache_wr_index  (cache_wr_index),
      .cache_wr_data   (cache_wr_data),
      .req_valid       (load_req_valid),
      .req_ready       (req_ready && load_busy),
      .req_addr        (load_req_addr),
      .req_bytes       (load_req_bytes),
      .beat_valid      (beat_valid && load_busy),
      .beat_ready      (load_beat_ready),
      .beat_data       (beat_data),
      .beat_count      (beat_count),
      .beat_last       (beat_last)
  );

  logic                     cache_rd_en;
  logic [CACHE_W-1:0]       cache_rd_index;
  logic [        3:0][63:0] cache_rd_data;

  hd_rate_cache #(
      .ENTRIES(CACHE_ENTRIES)
  ) u_cache (
      .clk     (clk),
      .wr_en   (cache_wr_en),
      .wr_index(cache_wr_index),
      .wr_data (cache_wr_data),
      .rd_en   (cache_rd_en),
      .rd_index(cache_rd_index),
      .rd_data (cache_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Packet walk, contributions and header coder
  // ---------------------------------------------------------------------------

  hd_t2_walk_if walk_bus ();
  hd_t2_contrib_if contrib_bus ();
  hd_t2_hdr_if hdr_bus ();

  logic                      walk_go;
  logic                      commit;
  logic                      sweep_go;
  logic                      walk_tile;
  logic                      walk_busy;
  logic         [       3:0] walk_layer;

  logic                      packet_nonempty;
  logic                      one_packet;
  logic                      resume;
  logic                      parked;
  logic         [ BLOCK_W:0] packet_base;
  logic                      fill_found;
  hd_rate_run_e              walk_run;
  logic         [       4:0] walk_packet_layer;
  logic         [PART_W-1:0] walk_packet_bin;
  logic         [      15:0] walk_packet;
  logic         [ BLOCK_W:0] walk_blocks;

  hd_rate_walk u_walk (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .job         (job_q),
      .tile_start  (walk_tile),
      .layer_start (sweep_go),
      .info_valid  (info_valid),
      .info_k      (info_k),
      .layer       (walk_layer),
      .one_packet  (one_packet),
      .progression (commit),
      .resume      (resume),
      .busy        (walk_busy),
      .parked      (parked),
      .nonempty    (packet_nonempty),
      .found       (fill_found),
      .coder_idle  (hdr_bus.idle),
      .run         (walk_run),
      .walk        (walk_bus),
      .packet_layer(walk_packet_layer),
      .packet_bin  (walk_packet_bin),
      .packet      (walk_packet),
      .packet_blocks(walk_blocks)
  );

  hd_rate_sweep_e                      sweep;
  logic                                keep;
  logic           [THRESH_W-1:0]       sweep_threshold;
  logic           [   BLOCK_W:0]       fill_from;
  logic           [   LEN_W-1:0]       cut_count;
  logic           [         1:0]       role_hi;
  logic           [         1:0]       role_lo;
  logic           [         1:0]       role_trial;
  logic           [   BLOCK_W:0]       fill_ordinal;
  logic           [ BLOCK_W-1:0]       fill_block;
  logic           [   LEN_W-1:0]       fill_start;
  logic           [   LEN_W-1:0]       fill_room;
  logic           [   LEN_W-1:0]       fill_rest;
  logic                                fill_term;
  logic                                fill_mark;
  logic           [ BLOCK_W-1:0]       fill_mark_block;
  logic                                record_valid;
  logic           [ BLOCK_W-1:0]       record_block;
  logic           [  PASS_W-1:0]       record_passes;
  logic           [   LEN_W-1:0]       record_bytes;
  logic                                packet_valid;
  logic                                packet_kept;
  logic           [  PART_W-1:0]       packet_bin;
  logic           [        31:0]       packet_body;
  logic                                prepare;
  logic                                prepare_busy;
  logic                                source_busy;
  logic                                stream_req_valid;
  logic                                stream_req_ready;
  logic           [ BLOCK_W-1:0]       stream_req_block;
  logic           [  PASS_W-1:0]       stream_req_first;
  logic           [    PASS_W:0]       stream_req_entries;
  logic                                stream_idle;
  logic                                stream_group_valid;
  logic           [         3:0][63:0] stream_group;
  logic                                stream_take;
  logic                                stream_abort;
  logic                                stream_beat_ready;
  logic                                stream_beat_valid;
  logic           [        31:0]       last_total;
  logic           [        31:0]       effective;
  logic           [        31:0]       kept_header_max;
  logic           [   BLOCK_W:0]       records_free;
  logic           [        31:0]       fill_gap;
  logic                                cut_valid;
  logic           [   BLOCK_W:0]       cut_ordinal;
  logic                                last_layer;
  logic           [ ROUND_W-1:0]       fill_round;
  logic           [   ROUND_W:0]       kept_rounds;
  logic                                round_moved;
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                fallback;
  /* verilator lint_on UNUSEDSIGNAL */

  hd_rate_source u_source (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (flush),
      .sweep             (sweep),
      .commit            (commit),
      .threshold         (sweep_threshold),
      .fill_from         (fill_from),
      .cut_count         (cut_count),
      .role_hi           (role_hi),
      .role_lo           (role_lo),
      .role_trial        (role_trial),
      .sop               (job_q.sop),
      .eph               (job_q.eph),
      .walk_start        (walk_go),
      .resume            (resume),
      .packet_base       (packet_base),
      .run               (walk_run),
      .nonempty          (packet_nonempty),
      .busy              (source_busy),
      .last_total        (last_total),
      .effective         (effective),
      .header_max        (kept_header_max),
      .records_free      (records_free),
      .walk_blocks       (walk_blocks),
      .gap               (fill_gap),
      .cut_valid         (cut_valid),
      .cut_ordinal       (cut_ordinal),
      .last_layer        (last_layer),
      .round             (fill_round),
      .kept_rounds       (kept_rounds),
      .round_moved       (round_moved),
      .fill_found        (fill_found),
      .fill_ordinal      (fill_ordinal),
      .fill_block        (fill_block),
      .fill_start        (fill_start),
      .fill_room         (fill_room),
      .fill_rest         (fill_rest),
      .fill_term         (fill_term),
      .fill_mark         (fill_mark),
      .fill_mark_block   (fill_mark_block),
      .layer             (walk_layer),
      .record_valid      (record_valid),
      .record_block      (record_block),
      .record_passes     (record_passes),
      .record_bytes      (record_bytes),
      .packet_valid      (packet_valid),
      .packet_kept       (packet_kept),
      .packet_bin        (packet_bin),
      .packet_body       (packet_body),
      .info_valid        (info_valid),
      .info_k            (info_k),
      .info_passes       (info_passes),
      .info_zero_planes  (info_zero_planes),
      .info_base         (info_base),
      .prepare           (prepare),
      .blocks            (layout_q.blocks),
      .prepare_busy      (prepare_busy),
      .streamed          (streamed_q),
      .cache_rd_en       (cache_rd_en),
      .cache_rd_index    (cache_rd_index),
      .cache_rd_data     (cache_rd_data),
      .stream_req_valid  (stream_req_valid),
      .stream_req_ready  (stream_req_ready),
      .stream_req_block  (stream_req_block),
      .stream_req_first  (stream_req_first),
      .stream_req_entries(stream_req_entries),
      .stream_idle       (stream_idle),
      .stream_group_valid(stream_group_valid),
      .stream_group      (stream_group),
      .stream_take       (stream_take),
      .stream_abort      (stream_abort),
      .walk              (walk_bus),
      .walk_layer        (walk_packet_layer),
      .walk_bin          (walk_packet_bin),
      .walk_packet       (walk_packet),
      .contrib           (contrib_bus)
  );

  hd_t2_coder #(
      .DRY  (1'b1),
      .TRIAL(1'b1)
  ) u_coder (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(flush),
      .in   (contrib_bus),
      .out  (hdr_bus)
  );

  assign hdr_bus.ready = 1'b1;

  // ---------------------------------------------------------------------------
  // Sweep totals
  // ---------------------------------------------------------------------------

  logic                       sweep_done;
  logic [         31:0]       sweep_bytes;
  logic [         31:0]       sweep_plain;
  logic [         15:0]       sweep_packets;
  logic [          4:0]       sweep_parts;
  logic [PARTS_MAX-1:0]       committed_bins;
  logic [PARTS_MAX-1:0][31:0] bin_bytes;
  // the tile-parts are formed in place in the bins
  logic                       compact;
  logic [    BIN_W-1:0]       compact_bin;
  logic [   PART_W-1:0]       parts;
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       sweep_running;
  logic                       packet_room;
  /* verilator lint_on UNUSEDSIGNAL */

  hd_rate_tally u_tally (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .tile_start    (tile_start),
      .sweep_go      (sweep_go),
      .commit        (commit),
      .one_packet    (one_packet),
      .keep          (keep),
      .walk_busy     (walk_busy),
      .source_busy   (source_busy),
      .packet_valid  (packet_valid),
      .packet_kept   (packet_kept),
      .packet_bin    (packet_bin),
      .packet_body   (packet_body),
      .packet_room   (packet_room),
      .header_done   (hdr_bus.done),
      .header_bytes  (hdr_bus.bytes),
      .header_plain  (hdr_bus.plain),
      .coder_idle    (hdr_bus.idle),
      .running       (sweep_running),
      .done          (sweep_done),
      .bytes         (sweep_bytes),
      .plain         (sweep_plain),
      .packets       (sweep_packets),
      .parts         (sweep_parts),
      .committed_bins(committed_bins),
      .bin_bytes     (bin_bytes),
      .compact       (compact),
      .compact_bin   (compact_bin),
      .compact_part  (parts[BIN_W-1:0]),
      .kept_header_max(kept_header_max)
  );

  // ---------------------------------------------------------------------------
  // Layer sequencer
  // ---------------------------------------------------------------------------

  logic                                ctrl_start;
  logic                                ctrl_busy;
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                searching;
  logic [  THRESH_W-1:0]               search_lo;
  logic [  THRESH_W-1:0]               search_hi;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                impossible;
  logic [LAYERS_MAX-1:0][THRESH_W-1:0] threshold;
  logic [          31:0]               packet_total;
  logic                                byte_req;
  logic [   BLOCK_W-1:0]               byte_block;
  logic [     LEN_W-1:0]               byte_offset;
  logic                                byte_valid;
  logic [           7:0]               byte_value;

  hd_rate_ctrl u_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .start          (ctrl_start),
      .layers         (job_q.layers),
      .budget         (job_q.budget),
      .searched       (searched),
      .budgeted       (budgeted),
      .sop            (job_q.sop),
      .eph            (job_q.eph),
      .part_per_layer (part_per_layer),
      .busy           (ctrl_busy),
      .searching      (searching),
      .search_lo      (search_lo),
      .search_hi      (search_hi),
      .impossible     (impossible),
      .threshold      (threshold),
      .packet_total   (packet_total),
      .prepare        (prepare),
      .prepare_busy   (prepare_busy),
      .sweep_go       (sweep_go),
      .sweep          (sweep),
      .commit         (commit),
      .keep           (keep),
      .layer          (walk_layer),
      .sweep_threshold(sweep_threshold),
      .fill_from      (fill_from),
      .cut_count      (cut_count),
      .role_hi        (role_hi),
      .role_lo        (role_lo),
      .role_trial     (role_trial),
      .sweep_done     (sweep_done),
      .sweep_bytes    (sweep_bytes),
      .sweep_unstuffed(sweep_plain),
      .sweep_packets  (sweep_packets),
      .sweep_parts    (sweep_parts),
      .fill_found     (fill_found),
      .fill_ordinal   (fill_ordinal),
      .fill_block     (fill_block),
      .fill_start     (fill_start),
      .fill_room      (fill_room),
      .fill_rest      (fill_rest),
      .fill_term      (fill_term),
      .byte_req       (byte_req),
      .byte_block     (byte_block),
      .byte_offset    (byte_offset),
      .byte_valid     (byte_valid),
      .byte_value     (byte_value),
      .records_free   (records_free),
      .fill_mark      (fill_mark),
      .fill_mark_block(fill_mark_block),
      .last_total     (last_total),
      .effective      (effective),
      .gap            (fill_gap),
      .cut_valid      (cut_valid),
      .cut_ordinal    (cut_ordinal),
      .last_layer     (last_layer),
      .round          (fill_round),
      .kept_rounds    (kept_rounds),
      .round_moved    (round_moved),
      .fallback       (fallback)
  );

  assign one_packet = sweep inside {SWEEP_FILL_FIND, SWEEP_FILL_WHOLE, SWEEP_FILL_CUT};
  assign resume     = one_packet && parked && fill_from >= packet_base;
  assign walk_go    = sweep_go || walk_tile;

  // ---------------------------------------------------------------------------
  // Pass entries from DRAM
  // ---------------------------------------------------------------------------

  hd_rate_stream u_stream (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .start      (stream_req_valid && stream_req_ready),
      .entries    (stream_req_entries),
      .abort      (stream_abort),
      .idle       (stream_idle),
      .beat_valid (stream_beat_valid),
      .beat_ready (stream_beat_ready),
      .beat_data  (beat_data),
      .beat_lo    (beat_lo),
      .beat_count (beat_count),
      .beat_last  (beat_last),
      .group_valid(stream_group_valid),
      .group      (stream_group),
      .group_take (stream_take)
  );

  hd_rate_port u_port (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (flush),
      .layout            (layout_q),
      .load_busy         (load_busy),
      .load_req_valid    (load_req_valid),
      .load_req_addr     (load_req_addr),
      .load_req_bytes    (load_req_bytes),
      .load_beat_ready   (load_beat_ready),
      .stream_req_valid  (stream_req_valid),
      .stream_req_ready  (stream_req_ready),
      .stream_req_block  (stream_req_block),
      .stream_req_first  (stream_req_first),
      .stream_req_entries(stream_req_entries),
      .stream_idle       (stream_idle),
      .stream_beat_ready (stream_beat_ready),
      .stream_beat_valid (stream_beat_valid),
      .byte_req          (byte_req),
      .byte_block        (byte_block),
      .byte_offset       (byte_offset),
      .byte_valid        (byte_valid),
      .byte_value        (byte_value),
      .req_valid         (req_valid),
      .req_ready         (req_ready),
      .req_addr          (req_addr),
      .req_bytes         (req_bytes),
      .beat_valid        (beat_valid),
      .beat_ready        (beat_ready),
      .beat_data         (beat_data),
      .beat_lo           (beat_lo),
      .beat_last         (beat_last)
  );

  // ---------------------------------------------------------------------------
  // Fill records
  // ---------------------------------------------------------------------------

  logic records_drained;
  logic records_offer;

  hd_rate_records u_records (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .clear       (idle),
      .write       (record_valid),
      .layer       (walk_layer),
      .block       (record_block),
      .passes      (record_passes),
      .bytes       (record_bytes),
      .free        (records_free),
      .offer       (records_offer),
      .drained     (records_drained),
      .fill_valid  (alloc.fill_valid),
      .fill_ready  (alloc.fill_ready),
      .fill_layer  (alloc.fill_layer),
      .fill_block  (alloc.fill_block),
      .fill_passes (alloc.fill_passes),
      .fill_bytes  (alloc.fill_bytes)
  );

  // ---------------------------------------------------------------------------
  // Tile job, tile-parts and the allocation offer
  // ---------------------------------------------------------------------------

  logic                       offer;
  logic [          7:0]       flags;

  hd_rate_job u_job (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .job            (job),
      .done           (done),
      .tok            (tok),
      .job_q          (job_q),
      .layout_q       (layout_q),
      .budgeted       (budgeted),
      .searched       (searched),
      .part_per_layer (part_per_layer),
      .tile_start     (tile_start),
      .idle           (idle),
      .load_start     (load_start),
      .load_busy      (load_busy),
      .streamed       (streamed),
      .streamed_q     (streamed_q),
      .walk_tile      (walk_tile),
      .walk_go        (walk_go),
      .walk_busy      (walk_busy),
      .ctrl_start     (ctrl_start),
      .ctrl_busy      (ctrl_busy),
      .impossible     (impossible),
      .packet_total   (packet_total),
      .committed_bins (committed_bins),
      .compact        (compact),
      .compact_bin    (compact_bin),
      .records_offer  (records_offer),
      .records_drained(records_drained),
      .offer          (offer),
      .offer_ready    (alloc.ready),
      .parts          (parts),
      .flags          (flags)
  );

  assign alloc.valid      = offer;
  assign alloc.tok        = tok;
  assign alloc.every_pass = ~searched;
  assign alloc.threshold  = threshold;
  assign alloc.parts      = parts;
  assign alloc.part_bytes = bin_bytes;
  assign alloc.flags      = flags;

endmodule
