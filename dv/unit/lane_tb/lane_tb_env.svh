// =============================================================================
// lane_tb_env.svh
// Driver, monitor and scoreboard of the lane testbench
// =============================================================================

class lane_tb_env;

  typedef enum int {
    DRV_WAIT,
    DRV_FILL,
    DRV_START
  } drv_state_e;

  virtual lane_tb_sys_if sys;
  virtual hd_lane_if     ctl;
  virtual hd_axi_wr_if   axi;

  lane_tb_rand           rng;
  lane_tb_gen            gen;
  lane_tb_axi            slave;

  // settings
  int                    blocks;
  int                    fill_gap_percent;
  int                    done_percent;
  int                    reset_every;
  longint                watchdog;
  bit                    trace;

  // driver
  drv_state_e            drv_state;
  lane_tb_case           filling;
  int                    beat;
  int                    order            [];
  bit                    fill_random;
  bit                    fill_driven;
  int                    issued;

  // block ownership, oldest first; a lane may hold a second block while
  // the first one's writes finish
  lane_tb_case           flight           [$];
  lane_tb_case           abandoned        [$];
  int                    grace;
  bit                    kill_window;

  // flush and reset in mid-block
  int                    kill_countdown;
  int                    kill_left;
  bit                    kill_by_reset;
  bit                    in_reset;
  int                    reset_clocks;
  lane_tb_case           kill_target;
  longint                kill_cycle;

  // done stability
  bit                    done_held;
  hd_blk_done_t          done_last;

  // statistics
  longint                cycle;
  longint                last_progress;
  int                    completed;
  int                    flushed;
  int                    resets;
  int                    late_done;
  longint                passes;
  longint                code_bytes;
  longint                busy_cycles;
  longint                mq_cycles;
  int                    block_pairs;
  int                    epoch_pairs;
  bit                    epoch_checkable;
  longint                stall_mq_cycles;
  int                    stall_at_pairs;
  int                    end_stalls;

  function new(virtual lane_tb_sys_if sys_in, virtual hd_lane_if ctl_in,
               virtual hd_axi_wr_if axi_in, longint unsigned seed);
    sys = sys_in;
    ctl = ctl_in;
    axi = axi_in;
    rng = new(seed, 3);
    gen = new(seed, CB_MAX_LOG2_DEF);
    slave = new(axi_in, seed);
    blocks = 20;
    fill_gap_percent = 20;
    done_percent = 70;
    reset_every = 0;
    watchdog = 0;
    void'($value$plusargs("blocks=%d", blocks));
    void'($value$plusargs("fill_gap=%d", fill_gap_percent));
    void'($value$plusargs("done_ready=%d", done_percent));
    void'($value$plusargs("reset_every=%d", reset_every));
    void'($value$plusargs("watchdog=%d", watchdog));
    trace = $test$plusargs("trace");
    fill_random = $test$plusargs("fill_order=random");
    if (watchdog == 0) watchdog = 300000 + 2 * slave.long_stall_max;
  endfunction

  // ---------------------------------------------------------------------------
  // Failure
  // ---------------------------------------------------------------------------

  function void fail(string message);
    $display("TEST FAILED: %s", message);
    $display("  at cycle %0d after %0d blocks", cycle, completed);
    $fatal(1, "lane testbench check failed");
  endfunction

  // ---------------------------------------------------------------------------
  // Main loop
  // ---------------------------------------------------------------------------

  task run();
    sys.rst_n = 1'b0;
    sys.flush = 1'b0;
    drive_idle_inputs();
    slave.idle_outputs();
    repeat (8) @(negedge sys.clk);
    sys.rst_n = 1'b1;
    drv_state = DRV_WAIT;
    issued = 0;

    forever begin
      @(negedge sys.clk);
      drive();
      #1;
      observe();
      if (finished()) break;
    end
    report();
  endtask

  function bit finished();
    return issued == blocks && drv_state == DRV_WAIT && filling == null && flight.size() == 0 &&
        kill_left == 0 && in_reset == 0 && slave.quiet() && !axi.awvalid;
  endfunction

  // ---------------------------------------------------------------------------
  // Drive, in the low phase of the clock
  // ---------------------------------------------------------------------------

  function void drive_idle_inputs();
    ctl.fill_valid  = 1'b0;
    ctl.fill_addr   = '0;
    ctl.fill_data   = '0;
    ctl.start_valid = 1'b0;
    ctl.blk         = '0;
    ctl.done_ready  = 1'b0;
  endfunction

  function void drive();
    cycle++;

    // flush or reset in mid-block
    if (kill_left > 0) begin
      kill_left--;
      if (kill_left == 0) begin
        sys.flush = 1'b0;
        sys.rst_n = 1'b1;
      end
    end else if (kill_countdown > 0) begin
      kill_countdown--;
      if (kill_countdown == 0 && flight.size() > 0 && flight[flight.size()-1] == kill_target &&
          !ctl.done_valid)
        start_kill();
    end
    in_reset = !sys.rst_n;
    if (!in_reset) reset_clocks = 0;

    if (in_reset) begin
      drive_idle_inputs();
      slave.idle_outputs();
      return;
    end

    slave.drive();
    ctl.done_ready = rng.chance(done_percent);

    // driver
    fill_driven = 0;
    ctl.fill_valid = 1'b0;
    ctl.start_valid = 1'b0;
    if (drv_state == DRV_WAIT && filling == null && issued < blocks && !waiting_for_kill()) begin
      filling = gen.next_case();
      if (filling == null)
        fail((gen.search_error != "") ? gen.search_error :
                                        "no block found with a carry into 0xFF at termination");
      slave.owners.push_back(filling);
      beat  = 0;
      order = new[filling.beats()];
      foreach (order[i]) order[i] = i;
      if (fill_random) begin
        for (int i = order.size() - 1; i > 0; i--) begin
          int j;
          int swap;
          j = rng.below(i + 1);
          swap = order[i];
          order[i] = order[j];
          order[j] = swap;
        end
      end
    end
    if (drv_state == DRV_WAIT && filling != null && ctl.idle && kill_left == 0)
      drv_state = DRV_FILL;
    if (drv_state == DRV_FILL && !rng.chance(fill_gap_percent)) begin
      ctl.fill_valid = 1'b1;
      ctl.fill_addr  = 10'(order[beat]);
      ctl.fill_data  = filling.beat(order[beat]);
      fill_driven    = 1;
    end
    if (drv_state == DRV_START) begin
      ctl.start_valid = 1'b1;
      ctl.blk = filling.blk;
    end
  endfunction

  // The next block is held back while a flush target is in flight, so the
  // flush lands on a block in mid-coding and never on a half-filled buffer.
  function bit waiting_for_kill();
    foreach (flight[i]) if (flight[i].flush_target && !flight[i].abandoned) return 1;
    return 0;
  endfunction

  function void start_kill();
    kill_by_reset = reset_every > 0 && (kill_target.number % reset_every == 0);
    kill_left = kill_by_reset ? rng.range(1, 6) : rng.range(1, 16);
    if (kill_by_reset) begin
      sys.rst_n = 1'b0;
      slave.reset();
      resets++;
    end else begin
      sys.flush = 1'b1;
      flushed++;
    end
    abandoned.delete();
    foreach (flight[i]) begin
      flight[i].abandoned = 1;
      abandoned.push_back(flight[i]);
    end
    flight.delete();
    kill_window = 1;
    kill_cycle = cycle;
    done_held = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Sample, just before the rising edge
  // ---------------------------------------------------------------------------

  function void observe();
    if (in_reset) begin
      check_reset_outputs();
      return;
    end

    if (trace)
      $display(
          "%0d idle %0b start %0b/%0b busy %0b mq %0b done %0b/%0b aw %0b/%0b w %0b/%0b b %0b",
          cycle,
          ctl.idle,
          ctl.start_valid,
          ctl.start_ready,
          ctl.busy,
          ctl.mq_active,
          ctl.done_valid,
          ctl.done_ready,
          axi.awvalid,
          axi.awready,
          axi.wvalid,
          axi.wready,
          axi.bvalid
      );
    slave.observe();
    if (slave.error != "") fail(context_text(slave.error));

    check_activity();
    check_fill();
    check_start();
    check_done();
    check_flush_address();

    if (cycle - last_progress > watchdog)
      fail($sformatf("watchdog: no fill, start or completion for %0d cycles", watchdog));
  endfunction

  function string context_text(string message);
    if (flight.size() > 0) return {message, " during ", flight[0].describe()};
    if (abandoned.size() > 0) return {message, " after abandoning ", abandoned[0].describe()};
    return message;
  endfunction

  // No port takes a transfer while the lane is in reset. The outputs are
  // reset on the first edge, so the check starts one clock in.
  function void check_reset_outputs();
    reset_clocks++;
    if (reset_clocks < 2) return;
    if (axi.awvalid || axi.wvalid) fail("AXI VALID high during reset");
    if (ctl.start_ready || ctl.done_valid) fail("start_ready or done_valid high during reset");
  endfunction

  function void check_activity();
    if (grace > 0) grace--;
    if (ctl.busy) busy_cycles++;
    if (ctl.mq_active) mq_cycles++;
    if (ctl.mq_active) block_pairs++;
    if (ctl.mq_active && slave.long_stall_active()) stall_mq_cycles++;

    // port B stall as a large block nears its end (design review T4)
    if (stall_at_pairs > 0 && block_pairs >= stall_at_pairs) begin
      slave.stall_left = rng.range(3000, 6000);
      slave.long_stalls++;
      end_stalls++;
      stall_at_pairs = 0;
    end

    if (kill_window || grace > 0) return;
    if (flight.size() > 0 && !ctl.busy) fail(context_text("busy low while a block is assigned"));
    if (flight.size() == 0 && ctl.busy) fail("busy high with no block assigned");
    if (flight.size() == 0 && ctl.mq_active) fail("mq_active high with no block assigned");
  endfunction

  function void check_fill();
    if (!fill_driven) return;
    if (!ctl.idle) fail($sformatf("idle fell during the fill of %s", filling.describe()));
    last_progress = cycle;
    beat++;
    if (beat == filling.beats()) drv_state = DRV_START;
  endfunction

  function void check_start();
    if (drv_state != DRV_START || !ctl.start_valid || !ctl.start_ready) return;
    if (flight.size() >= 2) fail(context_text("start taken while two blocks own the lane"));
    if (flight.size() == 0) begin
      block_pairs = 0;
      epoch_pairs = 0;
      epoch_checkable = 1;
    end
    flight.push_back(filling);
    kill_target = filling;
    filling   = null;
    drv_state = DRV_WAIT;
    issued++;
    grace = 2;
    kill_window = 0;
    last_progress = cycle;
    if (kill_target.flush_target)
      kill_countdown = rng.range(
          1, (kill_target.expected.syms.size() / 2 > 2) ? kill_target.expected.syms.size() / 2 : 2
      );
    if (gen.mode == "t4" && int'(kill_target.blk.width) * int'(kill_target.blk.height) >= 1024)
      stall_at_pairs = block_pairs + pair_count(kill_target) * 9 / 10;
  endfunction

  // While flush is high the writer may finish an offered address but must
  // not offer a new one.
  bit aw_was_valid;
  bit aw_was_taken;
  function void check_flush_address();
    if (sys.flush && axi.awvalid && (!aw_was_valid || aw_was_taken))
      fail(context_text($sformatf("new AW at 0x%08h offered while flush is high", axi.awaddr)));
    aw_was_valid = axi.awvalid;
    aw_was_taken = axi.awvalid && axi.awready;
  endfunction

  // ---------------------------------------------------------------------------
  // Completion and scoreboard
  // ---------------------------------------------------------------------------

  function void check_done();
    lane_tb_case item;
    string       message;
    string       stop_text;
    if (done_held && !kill_window) begin
      if (!ctl.done_valid) fail("done_valid fell before done_ready");
      if (ctl.done != done_last) fail("done record changed while waiting for done_ready");
    end
    done_held = ctl.done_valid && !ctl.done_ready;
    done_last = ctl.done;
    if (!(ctl.done_valid && ctl.done_ready)) return;

    // a completion in the clock the flush arrives is still a valid one
    item = (flight.size() > 0) ? flight[0] : null;
    if (item == null && abandoned.size() > 0 && cycle - kill_cycle <= 1) begin
      item = abandoned[0];
      late_done++;
    end
    if (item == null) fail("done with no block assigned");
    if (slave.open_for(item) > 0 || (axi.awvalid && item.holds(axi.awaddr)))
      fail($sformatf(
           "done before the last write response (%0d bursts open) in %s",
           slave.open_for(item) + ((axi.awvalid && item.holds(axi.awaddr)) ? 1 : 0),
           item.describe()
           ));

    message = compare(item, ctl.done);
    if (message == "" && flight.size() > 0 && item == flight[0]) message = check_pairs(item);
    if (message != "") begin
      dump_lengths(item, ctl.done);
      fail({item.describe(), ": ", message});
    end

    if (flight.size() > 0 && item == flight[0]) void'(flight.pop_front());
    else void'(abandoned.pop_front());
    foreach (slave.owners[k]) begin
      if (slave.owners[k] == item) begin
        slave.owners.delete(k);
        break;
      end
    end
    stop_text = item.expected.area_overflow ? ", area stop" : "";
    $display("lane_tb: %s, %0d passes, %0d bytes%s, done at cycle %0d", item.describe(),
             item.expected.passes, item.expected.final_length(), stop_text, cycle);
    completed++;
    grace = 2;
    last_progress = cycle;
    passes += item.expected.passes;
    code_bytes += item.expected.final_length();
  endfunction

  function byte unsigned seen_byte(int unsigned addr, output bit present);
    present = slave.mem.exists(addr);
    return present ? slave.mem[addr] : 8'h00;
  endfunction

  function string byte_text(byte unsigned value, bit present);
    return present ? $sformatf("0x%02h", value) : "nothing written";
  endfunction

  function string compare(lane_tb_case item, hd_blk_done_t seen);
    hd_model_block        expected;
    byte unsigned         value;
    byte unsigned         after;
    bit                   present;
    bit                   present_after;
    int                   length;
    int                   previous;
    int                   table_size;
    logic          [23:0] entry_length;
    expected = item.expected;

    // done record
    if (seen.slot != item.blk.slot || seen.seq != item.blk.seq || seen.index != item.blk.index)
      return $sformatf(
          "done ids slot %0d seq %0d index %0d, expected %0d %0d %0d",
          seen.slot,
          seen.seq,
          seen.index,
          item.blk.slot,
          item.blk.seq,
          item.blk.index
      );
    if (seen.passes != PASS_W'(expected.passes))
      return $sformatf("done pass count expected %0d seen %0d", expected.passes, seen.passes);
    if (seen.length != LEN_W'(expected.final_length()))
      return $sformatf("done length expected %0d seen %0d", expected.final_length(), seen.length);
    if (seen.area_overflow != expected.area_overflow)
      return $sformatf(
          "done area overflow expected %0d seen %0d", expected.area_overflow, seen.area_overflow
      );

    // stuffing rule on what the lane wrote
    length = int'(seen.length);
    for (int i = 0; i + 1 < length; i++) begin
      value = seen_byte(item.blk.code_addr + i, present);
      after = seen_byte(item.blk.code_addr + i + 1, present_after);
      if (present && present_after && value == 8'hFF && after > 8'h8F)
        return $sformatf("code bytes %0d and %0d are 0xFF 0x%02h", i, i + 1, after);
    end

    // pass lengths as written
    previous = 0;
    for (int p = 0; p < int'(seen.passes); p++) begin
      for (int i = 0; i < 3; i++)
      entry_length[8*i+:8] = seen_byte(item.blk.table_addr + 16 + 8 * p + i, present);
      if (int'(entry_length) < previous)
        return $sformatf(
            "pass %0d length %0d below pass %0d length %0d", p, entry_length, p - 1, previous
        );
      previous = int'(entry_length);
      if (entry_length > 1) begin
        value = seen_byte(item.blk.code_addr + entry_length - 1, present);
        if (present && value == 8'hFF)
          return $sformatf("pass %0d length %0d ends on 0xFF", p, entry_length);
      end
    end

    // code bytes against the model
    for (int i = 0; i < expected.final_length(); i++) begin
      value = seen_byte(item.blk.code_addr + i, present);
      if (!present || value != expected.data[i])
        return $sformatf(
            "code byte %0d of %0d expected 0x%02h seen %s",
            i,
            expected.final_length(),
            expected.data[i],
            byte_text(
                value, present
            )
        );
    end

    // pass table, summary and every entry
    table_size = 16 + 8 * expected.passes;
    for (int i = 0; i < table_size; i++) begin
      value = seen_byte(item.blk.table_addr + i, present);
      if (!present || value != item.table_bytes[i])
        return $sformatf(
            "pass table byte %0d (%s) expected 0x%02h seen %s",
            i,
            table_field(
                i
            ),
            item.table_bytes[i],
            byte_text(
                value, present
            )
        );
    end
    return "";
  endfunction

  function int pair_count(lane_tb_case item);
    int pairs;
    pairs = 0;
    foreach (item.expected.syms[i]) if (item.expected.syms[i].op == SYM_CX) pairs++;
    return pairs;
  endfunction

  // mq_active counts context-decision pairs. Raw bits and the symbols that
  // follow an area stop are not pairs of the model, so blocks with either are
  // left out. Blocks may overlap in the lane, so the count is checked over
  // each stretch from an empty lane to the next.
  function string check_pairs(lane_tb_case item);
    foreach (item.expected.syms[i]) if (item.expected.syms[i].op == SYM_RAW) epoch_checkable = 0;
    if (item.expected.area_overflow) epoch_checkable = 0;
    epoch_pairs += pair_count(item);
    if (flight.size() > 1 || !epoch_checkable) return "";
    if (block_pairs != epoch_pairs)
      return $sformatf(
          "mq_active in %0d clocks, expected one a pair, %0d pairs", block_pairs, epoch_pairs
      );
    return "";
  endfunction

  // Pass lengths of both sides, printed before a failure
  function void dump_lengths(lane_tb_case item, hd_blk_done_t seen);
    string        line;
    bit           present;
    logic  [23:0] entry_length;
    line = "";
    for (int p = 0; p < item.expected.passes; p++) begin
      line = {line, $sformatf(" %0d", item.expected.length[p])};
      if (item.expected.term[p]) line = {line, "t"};
    end
    $display("  expected lengths:%s", line);
    line = "";
    for (int p = 0; p < int'(seen.passes); p++) begin
      for (int i = 0; i < 3; i++)
      entry_length[8*i+:8] = seen_byte(item.blk.table_addr + 16 + 8 * p + i, present);
      present = seen_byte(item.blk.table_addr + 16 + 8 * p + 3, present) & 1;
      line = {line, $sformatf(" %0d", entry_length)};
      if (present) line = {line, "t"};
    end
    $display("  seen lengths:%s", line);
  endfunction

  static function string table_field(int offset);
    int entry;
    int position;
    if (offset < 16) begin
      case (offset / 4)
        0: return (offset == 0) ? "pass count" : (offset == 1) ? "zero bit-planes" : "flags";
        1: return "final length";
        2: return "hull point count";
        default: return "block index";
      endcase
    end
    entry = (offset - 16) / 8;
    position = (offset - 16) % 8;
    if (position < 3) return $sformatf("pass %0d length", entry);
    if (position == 3) return $sformatf("pass %0d segment and hull flags", entry);
    if (position < 6) return $sformatf("pass %0d pad", entry);
    return $sformatf("pass %0d slope", entry);
  endfunction

  // ---------------------------------------------------------------------------
  // Summary
  // ---------------------------------------------------------------------------

  function void report();
    $display("lane_tb: %0d blocks coded, %0d flushed, %0d reset, %0d passes, %0d code bytes",
             completed, flushed, resets, passes, code_bytes);
    $display("lane_tb: %0d cycles, busy %0d, mq_active %0d, %0d bursts, %0d beats", cycle,
             busy_cycles, mq_cycles, slave.bursts, slave.beats);
    $display("lane_tb: %0d long AWREADY stalls over %0d cycles, mq_active in %0d of them",
             slave.long_stalls, slave.stall_cycles, stall_mq_cycles);
    if (late_done > 0) $display("lane_tb: %0d blocks completed as the flush arrived", late_done);
    if (end_stalls > 0)
      $display("lane_tb: %0d port B stalls started as a large block ended", end_stalls);
  endfunction

endclass
