// =============================================================================
// hd_rate_walk.sv
// Packet walks of the rate stage's dry runs
// =============================================================================

module hd_rate_walk
  import hd_pkg::*;
  import hd_t2_pkg::*;
  import hd_rate_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            flush,
    input  hd_job_t                         job,
    // tile start: node clear and zero bit-planes, then the packets of a layer
    input  logic                            tile_start,
    input  logic                            layer_start,
    // block summaries written to their records, in block order
    input  logic                            info_valid,
    input  logic              [BLOCK_W-1:0] info_k,
    input  logic              [        3:0] layer,
    input  logic                            one_packet,
    // the commit sweep walks the job's order, so its fill records come in
    // the order of hd_t2's walk
    input  logic                            progression,
    input  logic                            resume,
    output logic                            busy,
    output logic                            parked,
    // the marked packet has a new contribution
    input  logic                            nonempty,
    // a fill trial's block has been marked
    input  logic                            found,
    input  logic                            coder_idle,
    output hd_rate_run_e                    run,
           hd_t2_walk_if.iter               walk,
    // packet in hand
    output logic              [        4:0] packet_layer,
    output logic              [ PART_W-1:0] packet_bin,
    output logic              [       15:0] packet,
    // blocks of the packet in hand
    output logic              [  BLOCK_W:0] packet_blocks
);

  hd_rate_walk_state_e        state;
  logic                       geom_started;
  logic                       cn_start;
  hd_rate_run_e               run_q;
  logic                       next_packet;
  logic                       redo;
  logic                       drained;
  logic                       resuming;
  // the next precinct is taken and set up while the packet in hand is walked
  logic                       ahead;
  logic                       staging;
  logic                       staged;
  logic                       look_ahead;
  logic                       stage_setup;
  logic                       take_staged;
  logic                       taken;
  logic                       move_staged;
  logic                       walk_end;
  logic                       setup_idle;
  logic                       blocks_ending;
  logic          [PART_W-1:0] sel_bin;
  logic          [PART_W-1:0] staged_bin;
  logic          [PART_W-1:0] hand_bin;
  logic                       coded;
  logic          [      15:0] packet_after;
  logic                       prime;
  logic                       primed;
  logic                       take_primed;
  // the iterator's next packet of the layer, or its end
  logic                       iter_end;
  logic                       iter_hit;
  logic                       next_found;
  logic                       next_none;

  // ---------------------------------------------------------------------------
  // Geometry, packet order and precinct walk
  // ---------------------------------------------------------------------------

  logic          [COMP_W-1:0] it_comp;
  logic          [ RES_W-1:0] it_res;
  logic          [       4:0] it_layer;
  logic          [TILE_W-1:0] it_px;
  logic          [TILE_W-1:0] it_py;
  // the precinct index only names packets in traces
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [PREC_W-1:0] it_prec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [       1:0] sel_band;
  logic                       geom_ready;
  hd_band_grid_t              band;
  hd_res_grid_t               res;
  logic                       iter_ready;
  logic                       iter_done;
  logic                       precinct_start;
  logic                       precinct_replay;
  logic                       precinct_done;
  logic                       use_iter;

  // canonical order: component, resolution, precincts in raster order
  logic          [COMP_W-1:0] cn_comp;
  logic          [ RES_W-1:0] cn_res;
  logic          [TILE_W-1:0] cn_px;
  logic          [TILE_W-1:0] cn_py;
  logic                       cn_ready;
  logic                       cn_done;
  logic                       cn_check;
  logic                       cn_valid;
  logic                       cn_last_cr;
  logic                       cn_advance;
  logic          [COMP_W-1:0] sel_comp;
  logic          [ RES_W-1:0] sel_res;
  logic          [TILE_W-1:0] pk_px;
  logic          [TILE_W-1:0] pk_py;

  assign sel_comp = use_iter ? it_comp : cn_comp;
  assign sel_res  = use_iter ? it_res : cn_res;
  assign pk_px    = use_iter ? it_px : cn_px;
  assign pk_py    = use_iter ? it_py : cn_py;

  hd_t2_geom u_geom (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .start   (state == WALK_GEOM && !geom_started),
      .job     (job),
      .ready   (geom_ready),
      .sel_comp(sel_comp),
      .sel_res (sel_res),
      .sel_band(sel_band),
      .band    (band),
      .res     (res)
  );

  // The geometry answers a clock after its select, so the canonical walk
  // takes a grid only when the select has held for a clock.
  logic                       grid_known;
  logic                       grid_iter;
  logic          [COMP_W-1:0] grid_comp;
  logic          [ RES_W-1:0] grid_res;
  logic                       cn_fresh;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      grid_known <= 1'b0;
      grid_iter  <= 1'b0;
      grid_comp  <= '0;
      grid_res   <= '0;
    end else begin
      grid_known <= 1'b1;
      grid_iter  <= use_iter;
      grid_comp  <= sel_comp;
      grid_res   <= sel_res;
    end
  end

  assign cn_fresh = grid_known && !grid_iter && !use_iter && grid_comp == cn_comp &&
                    grid_res == cn_res;

  assign cn_valid   = (int'(cn_comp) < int'(job.ncomp)) && (cn_res <= job.comp[cn_comp].levels) &&
                      (res.cols != '0) && (res.rows != '0);
  assign cn_last_cr = (int'(cn_comp) + 1 >= int'(job.ncomp)) &&
                      (cn_res >= job.comp[cn_comp].levels);

  // One precinct a clock; a component and resolution without precincts costs
  // a clock of its own.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      cn_comp  <= '0;
      cn_res   <= '0;
      cn_px    <= '0;
      cn_py    <= '0;
      cn_ready <= 1'b0;
      cn_done  <= 1'b0;
      cn_check <= 1'b0;
    end else if (cn_start) begin
      cn_comp  <= '0;
      cn_res   <= '0;
      cn_ready <= 1'b0;
      cn_done  <= 1'b0;
      cn_check <= 1'b1;
    end else if (cn_check) begin
      if (!cn_fresh) begin
        cn_check <= 1'b1;
      end else if (cn_valid) begin
        cn_px    <= '0;
        cn_py    <= '0;
        cn_ready <= 1'b1;
        cn_check <= 1'b0;
      end else if (cn_last_cr) begin
        cn_done  <= 1'b1;
        cn_check <= 1'b0;
      end else if (cn_res >= job.comp[cn_comp].levels) begin
        cn_res  <= '0;
        cn_comp <= cn_comp + 1'b1;
      end else begin
        cn_res <= cn_res + 1'b1;
      end
    end else if (cn_ready && cn_advance) begin
      if (cn_px + 1'b1 < res.cols) begin
        cn_px <= cn_px + 1'b1;
      end else if (cn_py + 1'b1 < res.rows) begin
        cn_px <= '0;
        cn_py <= cn_py + 1'b1;
      end else begin
        cn_ready <= 1'b0;
        if (cn_last_cr) begin
          cn_done <= 1'b1;
        end else begin
          cn_check <= 1'b1;
          if (cn_res >= job.comp[cn_comp].levels) begin
            cn_res  <= '0;
            cn_comp <= cn_comp + 1'b1;
          end else begin
            cn_res <= cn_res + 1'b1;
          end
        end
      end
    end
  end

  // The commit sweep takes the packets of one layer in the job's order.
  hd_t2_iter #(
      .DRY(1'b1)
  ) u_iter (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .job(job),
      .res(res),
      .start_pre(1'b0),
      .start_pkt(layer_start && !resuming && progression),
      .one_layer(1'b1),
      .walk_layer(layer),
      .advance  (use_iter && iter_ready &&
                 ((state == WALK_PACKET && !ahead && 4'(it_layer) != layer) ||
                  (next_packet && !ahead) || look_ahead || (staging && !iter_end && !iter_hit))),
      .ready(iter_ready),
      .done(iter_done),
      .it_comp(it_comp),
      .it_res(it_res),
      .it_layer(it_layer),
      .it_px(it_px),
      .it_py(it_py),
      .it_prec(it_prec)
  );

  hd_t2_walk_if inner ();

  hd_rate_blocks u_blocks (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .setup      (precinct_start || stage_setup),
      .start      (precinct_start || take_staged),
      .replay     (precinct_replay),
      .cancel     (state == WALK_OPENED && !coded),
      .block_op   ((state == WALK_LAYOUT_WALK) ? COP_LAYOUT :
                   (state == WALK_CODE_WALK) ? COP_CODE : COP_MARK),
      .single_band(sel_res == '0),
      .px         (pk_px),
      .py         (pk_py),
      .sel_band   (sel_band),
      .band       (band),
      .walk       (inner),
      .count      (packet_blocks),
      .setup_idle (setup_idle),
      .ending     (blocks_ending),
      .done       (precinct_done)
  );

  // The packet found by a search is walked again, with the kept
  // contribution and then with the trial one, before the walk ends.
  assign redo = state == WALK_CLOSE && walk.ready && run_q == RUN_SEARCH && found;
  assign next_packet = state == WALK_CLOSE && walk.ready &&
                       (run_q == RUN_FULL || (run_q == RUN_SEARCH && !found));
  assign cn_advance = (!use_iter && next_packet && !ahead) || (!use_iter && look_ahead) ||
                      (state == WALK_LAYOUT_WALK && precinct_done);

  assign iter_end   = iter_done || (iter_ready && (it_layer[4] || 4'(it_layer) > layer));
  assign iter_hit   = iter_ready && !iter_end && 4'(it_layer) == layer;
  assign next_found = use_iter ? iter_hit : cn_ready;
  assign next_none  = use_iter ? iter_end : cn_done;

  // Once the packet in hand has its bands, the canonical walk moves on to the
  // next precinct and sets it up in the other bank, so the next packet starts
  // its marking walk as the packet in hand closes.
  // The commit sweep looks ahead through the iterator in the same way,
  // passing over the packets of other layers.
  assign look_ahead  = !ahead && setup_idle && (!use_iter || iter_ready) &&
                       (state inside {WALK_MARK_WALK, WALK_OPEN, WALK_OPENED, WALK_CODE_WALK});
  assign stage_setup = staging && next_found;
  // The bank is handed over while the packet end waits, once no redo or
  // trial can follow, so the handover does not wait on the source's ready.
  assign take_staged = ahead && staged && !taken && precinct_done &&
                       ((state == WALK_CLOSE &&
                         (run_q == RUN_FULL || (run_q == RUN_SEARCH && !found))) ||
                        state == WALK_PACKET);
  assign move_staged = (next_packet && ahead && (taken || take_staged)) ||
                       (state == WALK_PACKET && take_staged);
  // the beat taken is the last of the precinct
  assign walk_end    = blocks_ending && inner.valid && inner.ready;

  // A one-packet sweep whose block lies at or after the packet of the last
  // one takes up the search at that packet, which the order still holds.
  assign resuming = state == WALK_IDLE && layer_start && one_packet && resume && parked;

  // a new precinct is set up; the same precinct is walked again from its
  // set-up
  assign precinct_start = (state == WALK_LAYOUT && cn_ready) ||
                          (state == WALK_PACKET && !use_iter && !ahead && cn_ready) ||
                          (state == WALK_PACKET && use_iter && !ahead && iter_hit);
  // The code walk is set going as the packet start waits, and is dropped
  // if the packet turns out empty.
  assign precinct_replay = resuming || (state == WALK_OPEN && precinct_done && run_q != RUN_SEARCH) ||
                           redo || (state == WALK_TRIAL && walk.ready);

  // ---------------------------------------------------------------------------
  // Summaries of the tile
  // ---------------------------------------------------------------------------

  // The layout walk runs while the tables load. A layout operation reads the
  // block's zero bit-planes from its record, so it is held until the
  // summary was written in an earlier clock. The record banks do not pass a
  // write to a read in the same clock.
  logic [BLOCK_W:0] summarized;
  logic             summary_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      summarized <= '0;
    end else if (state == WALK_IDLE && tile_start) begin
      summarized <= '0;
    end else if (info_valid) begin
      summarized <= (BLOCK_W + 1)'(info_k) + 1'b1;
    end
  end

  assign summary_wait = state == WALK_LAYOUT_WALK && inner.op == COP_LAYOUT &&
                        (BLOCK_W + 1)'(inner.block) >= summarized;

  // ---------------------------------------------------------------------------
  // Operations
  // ---------------------------------------------------------------------------

  logic walking;

  assign coded   = nonempty && run_q != RUN_SEARCH;
  assign walking = (state inside {WALK_LAYOUT_WALK, WALK_MARK_WALK, WALK_CODE_WALK}) ||
                   (state == WALK_OPENED && coded);
  // A canonical walk that ends sets up the first precinct again, so the
  // next canonical walk of the layer takes it at once instead of waiting for
  // its set-up. The layout walk does not, because the staged tile-part bin
  // follows the layer, which changes before the first sweep.
  assign prime = !use_iter && state == WALK_PACKET &&
                 ((ahead && !take_staged && !staging && !staged) || (!ahead && cn_done));
  assign take_primed = state == WALK_IDLE && layer_start && !resuming && !tile_start && primed &&
                       !progression;
  assign cn_start = (state == WALK_CLEAR && walk.ready) || prime ||
                    (state == WALK_IDLE && layer_start && !resuming && !tile_start && !take_primed);
  assign walk.valid = walking ? inner.valid && !summary_wait :
                      (state inside {WALK_CLEAR, WALK_OPEN, WALK_CLOSE, WALK_TRIAL});
  assign walk.op     = walking ? inner.op :
                       (state == WALK_CLEAR) ? COP_CLEAR : (state == WALK_OPEN) ? COP_OPEN :
                       (state == WALK_TRIAL) ? COP_TRIAL : COP_CLOSE;
  assign inner.ready = walking && walk.ready && !summary_wait;
  // Only packets of the layer in hand are walked, and the iterator may run
  // ahead of the packet in hand.
  assign packet_layer = 5'(layer);
  assign walk.width = inner.width;
  assign walk.height = inner.height;
  assign walk.base = inner.base;
  assign walk.block = inner.block;
  assign walk.x = inner.x;
  assign walk.y = inner.y;
  assign busy = state != WALK_IDLE;
  assign run = run_q;

  // Tile-parts are binned as the job's split rule gives, whatever the order
  // of the walk.
  assign sel_bin = !job.tp_split ? '0 :
                   (job.prog == PROG_LRCP) ? PART_W'(layer) :
                   (job.prog == PROG_CPRL) ? PART_W'(sel_comp) :
                   (job.prog == PROG_PCRL) ? '0 : PART_W'(sel_res);
  assign packet_bin = hand_bin;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      ahead      <= 1'b0;
      staging    <= 1'b0;
      staged     <= 1'b0;
      taken      <= 1'b0;
      staged_bin <= '0;
      hand_bin   <= '0;
    end else begin
      if (prime) begin
        ahead   <= 1'b1;
        staging <= 1'b1;
        staged  <= 1'b0;
        taken   <= 1'b0;
      end else if (cn_start) begin
        ahead   <= 1'b0;
        staging <= 1'b0;
        staged  <= 1'b0;
        taken   <= 1'b0;
      end else if (look_ahead) begin
        ahead   <= 1'b1;
        staging <= 1'b1;
      end else if (staging && (next_found || next_none)) begin
        staging <= 1'b0;
        staged  <= next_found;
      end else if (move_staged || (ahead && !staging && !staged && state == WALK_PACKET)) begin
        ahead  <= 1'b0;
        staged <= 1'b0;
        taken  <= 1'b0;
      end else if (take_staged) begin
        taken <= 1'b1;
      end
      if (stage_setup) begin
        staged_bin <= sel_bin;
      end
      if (precinct_start) begin
        hand_bin <= sel_bin;
      end else if (move_staged) begin
        hand_bin <= staged_bin;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  // The next packet number is formed a clock ahead, so the packet end's
  // ready selects it without an increment behind it. Packets are at least
  // four clocks apart.
  always_ff @(posedge clk) begin
    packet_after <= packet + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      primed <= 1'b0;
    end else if (prime) begin
      primed <= 1'b1;
    end else if (cn_start || tile_start || (state == WALK_IDLE && layer_start)) begin
      primed <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state        <= WALK_IDLE;
      geom_started <= 1'b0;
      packet       <= '0;
      run_q        <= RUN_FULL;
      drained      <= 1'b0;
      parked       <= 1'b0;
      use_iter     <= 1'b0;
    end else begin
      case (state)
        WALK_IDLE: begin
          if (tile_start) begin
            use_iter     <= 1'b0;
            geom_started <= 1'b0;
            run_q        <= RUN_FULL;
            parked       <= 1'b0;
            state        <= WALK_GEOM;
          end else if (resuming) begin
            run_q <= RUN_SEARCH;
            state <= WALK_MARK_WALK;
          end else if (layer_start) begin
            use_iter <= progression;
            packet <= '0;
            run_q  <= one_packet ? RUN_SEARCH : RUN_FULL;
            parked <= 1'b0;
            state  <= WALK_PACKET;
          end
        end

        WALK_GEOM: begin
          geom_started <= 1'b1;
          if (geom_started && geom_ready) begin
            state <= WALK_CLEAR;
          end
        end

        WALK_CLEAR: begin
          if (walk.ready) begin
            state <= WALK_LAYOUT;
          end
        end

        // every precinct once, for the zero bit-plane trees
        WALK_LAYOUT: begin
          if (cn_done) begin
            state <= WALK_IDLE;
          end else if (cn_ready) begin
            state <= WALK_LAYOUT_WALK;
          end
        end

        WALK_LAYOUT_WALK: begin
          if (precinct_done) begin
            state <= WALK_LAYOUT;
          end
        end

        // Packets of other layers are passed over, and the walk ends after
        // the last packet of the layer.
        WALK_PACKET: begin
          if (ahead) begin
            if (take_staged) begin
              state <= WALK_MARK_WALK;
            end else if (!staging && !staged) begin
              state <= WALK_IDLE;
            end
          end else if (!use_iter) begin
            if (cn_done) begin
              state <= WALK_IDLE;
            end else if (cn_ready) begin
              state <= WALK_MARK_WALK;
            end
          end else if (iter_done || (iter_ready && 4'(it_layer) > layer) ||
                       (iter_ready && it_layer[4])) begin
            state <= WALK_IDLE;
          end else if (iter_ready && 4'(it_layer) == layer) begin
            state <= WALK_MARK_WALK;
          end
        end

        WALK_MARK_WALK: begin
          if (precinct_done || walk_end) begin
            state <= WALK_OPEN;
          end
        end

        WALK_OPEN: begin
          if (walk.ready) begin
            state <= WALK_OPENED;
          end
        end

        // The source has marked every block once it takes the packet start,
        // and the code walk's first beat may go in this clock.
        WALK_OPENED: begin
          state <= coded ? WALK_CODE_WALK : WALK_CLOSE;
        end

        WALK_CODE_WALK: begin
          if (precinct_done || walk_end) begin
            state <= WALK_CLOSE;
          end
        end

        WALK_CLOSE: begin
          if (redo) begin
            run_q <= RUN_KEPT;
            state <= WALK_MARK_WALK;
          end else if (walk.ready && run_q == RUN_KEPT) begin
            run_q   <= RUN_TRIAL;
            drained <= 1'b0;
            state   <= WALK_DRAIN;
          end else if (walk.ready && run_q == RUN_TRIAL) begin
            parked <= 1'b1;
            state  <= WALK_IDLE;
          end else if (next_packet) begin
            packet <= packet_after;
            state  <= move_staged ? WALK_MARK_WALK : WALK_PACKET;
          end
        end

        // The kept packet leaves the coder before the next trial starts,
        // because the coder takes a trial only with its tree levels empty.
        // The source passes the packet end on first.
        WALK_DRAIN: begin
          if (walk.ready) begin
            drained <= 1'b1;
          end
          if (drained && coder_idle) begin
            state <= WALK_TRIAL;
          end
        end

        // fresh coder trial for the packet with the block tried
        WALK_TRIAL: begin
          if (walk.ready) begin
            state <= WALK_MARK_WALK;
          end
        end

        default: state <= WALK_IDLE;
      endcase
    end
  end

endmodule
