// =============================================================================
// hd_tb_tests_err.svh
// Error, abort, reset and queue tests at the top level
// =============================================================================

// -----------------------------------------------------------------------------
// Port observer
// -----------------------------------------------------------------------------

class hd_tb_port_event;
  longint      cycle;
  string       port;
  bit          write;
  int          id;
  int unsigned addr;
  int          len;
endclass

class hd_tb_apb_event;
  longint    setup;
  longint    done;
  bit        write;
  bit [11:0] addr;
  bit        slverr;
endclass

class hd_tb_observer;
  virtual hd_tb_apb_if apb_vif;
  virtual hd_tb_axi_if a_vif;
  virtual hd_tb_axi_if b_vif;
  hd_tb_axi_monitor    a_monitor;
  hd_tb_axi_monitor    b_monitor;

  // clocks counted by every watcher from the same start
  longint              cycle;
  longint              release_cycle  = -1;
  bit                  reset_seen;

  hd_tb_port_event     events     [$];
  hd_tb_apb_event      accesses   [$];
  longint              irq_rises  [$];
  longint              error_cycles [$];
  string               error_names  [$];

  // abort window: the clock that started it, and what followed
  bit                  watch_errors;
  bit                  watch_ctrl;
  longint              abort_cycle    = -1;
  string               late_addresses [$];
  longint              first_irq      = -1;
  int                  open_at_irq    = -1;

  function new(virtual hd_tb_apb_if apb_vif, virtual hd_tb_axi_if a_vif,
               virtual hd_tb_axi_if b_vif, hd_tb_axi_monitor a_monitor,
               hd_tb_axi_monitor b_monitor);
    this.apb_vif   = apb_vif;
    this.a_vif     = a_vif;
    this.b_vif     = b_vif;
    this.a_monitor = a_monitor;
    this.b_monitor = b_monitor;
  endfunction

  function void clear_abort();
    watch_errors = 0;
    watch_ctrl   = 0;
    abort_cycle  = -1;
    first_irq    = -1;
    open_at_irq  = -1;
    late_addresses.delete();
  endfunction

  function hd_tb_apb_event last_access(bit [11:0] addr);
    for (int i = accesses.size() - 1; i >= 0; i--) if (accesses[i].addr == addr) return accesses[i];
    return null;
  endfunction

  task start();
    fork
      watch_apb();
      watch_axi("a", a_vif);
      watch_axi("b", b_vif);
    join_none
  endtask

  // ---------------------------------------------------------------------------
  // APB and interrupt
  // ---------------------------------------------------------------------------

  task watch_apb();
    bit             was_reset = 0;
    bit             irq_was = 0;
    hd_tb_apb_event open;
    forever begin
      @(apb_vif.mon);
      cycle++;

      // Outputs stay low in every clock with rst_n low after the first reset
      if (!apb_vif.mon.rst_n) begin
        if (reset_seen && (apb_vif.mon.pready || apb_vif.mon.pslverr || apb_vif.mon.irq))
          hd_tb_report::error($sformatf(
                              "PREADY %0d PSLVERR %0d IRQ %0d in a clock with rst_n low (%s clock)",
                              apb_vif.mon.pready,
                              apb_vif.mon.pslverr,
                              apb_vif.mon.irq,
                              was_reset ? "later" : "first"
                              ));
        reset_seen = 1;
        was_reset  = 1;
        irq_was    = 0;
        open       = null;
        continue;
      end
      if (was_reset) release_cycle = cycle;
      was_reset = 0;
      if (!reset_seen) continue;

      if (apb_vif.mon.psel && !apb_vif.mon.penable) begin
        open       = new();
        open.setup = cycle;
        open.write = apb_vif.mon.pwrite;
        open.addr  = apb_vif.mon.paddr;
      end
      if (apb_vif.mon.psel && apb_vif.mon.penable && apb_vif.mon.pready && open != null) begin
        open.done   = cycle;
        open.slverr = apb_vif.mon.pslverr;
        accesses.push_back(open);
        if (accesses.size() > 4096) void'(accesses.pop_front());
        if (watch_ctrl && open.write && open.addr == hd_tb_regs::offset(REG_CTRL) &&
            abort_cycle < 0)
          abort_cycle = cycle;
        open = null;
      end

      if (apb_vif.mon.irq && !irq_was) begin
        irq_rises.push_back(cycle);
        if (abort_cycle >= 0 && first_irq < 0) begin
          first_irq   = cycle;
          open_at_irq = a_monitor.open_count() + b_monitor.open_count();
        end
      end
      irq_was = apb_vif.mon.irq;
    end
  endtask

  // ---------------------------------------------------------------------------
  // AXI handshakes, error responses and addresses after an abort
  // ---------------------------------------------------------------------------

  task watch_axi(string port, virtual hd_tb_axi_if vif);
    bit ar_was = 0;
    bit aw_was = 0;
    bit ar_took = 0;
    bit aw_took = 0;
    longint count = 0;
    forever begin
      @(vif.mon);
      count++;
      if (!vif.mon.rst_n) begin
        ar_was = 0;
        aw_was = 0;
        continue;
      end

      // An address counts as new when VALID rises or follows a handshake.
      // VALID may still rise in the two clocks after the abort starts.
      if (abort_cycle >= 0 && count >= abort_cycle + 3) begin
        if (vif.mon.arvalid && (!ar_was || ar_took))
          late_addresses.push_back($sformatf(
                                   "%s AR id %0d 0x%08h at clock %0d, abort at %0d",
                                   port,
                                   vif.mon.arid,
                                   vif.mon.araddr,
                                   count,
                                   abort_cycle
                                   ));
        if (vif.mon.awvalid && (!aw_was || aw_took))
          late_addresses.push_back($sformatf(
                                   "%s AW id %0d 0x%08h at clock %0d, abort at %0d",
                                   port,
                                   vif.mon.awid,
                                   vif.mon.awaddr,
                                   count,
                                   abort_cycle
                                   ));
      end
      ar_was  = vif.mon.arvalid;
      aw_was  = vif.mon.awvalid;
      ar_took = vif.mon.arvalid && vif.mon.arready;
      aw_took = vif.mon.awvalid && vif.mon.awready;

      if (ar_took) add(count, port, 0, vif.mon.arid, vif.mon.araddr, vif.mon.arlen);
      if (aw_took) add(count, port, 1, vif.mon.awid, vif.mon.awaddr, vif.mon.awlen);

      if (vif.mon.rvalid && vif.mon.rready && vif.mon.rresp[1])
        error_seen(count, $sformatf("%s read id %0d", port, vif.mon.rid));
      if (vif.mon.bvalid && vif.mon.bready && vif.mon.bresp[1])
        error_seen(count, $sformatf("%s write id %0d", port, vif.mon.bid));
    end
  endtask

  function void add(longint at, string port, bit write, int id, int unsigned addr, int len);
    hd_tb_port_event event_seen = new();
    event_seen.cycle = at;
    event_seen.port  = port;
    event_seen.write = write;
    event_seen.id    = id;
    event_seen.addr  = addr;
    event_seen.len   = len;
    events.push_back(event_seen);
  endfunction

  function void error_seen(longint at, string name);
    error_cycles.push_back(at);
    error_names.push_back(name);
    if (watch_errors && abort_cycle < 0) abort_cycle = at;
  endfunction
endclass

// -----------------------------------------------------------------------------
// One tile of a fault run and what its ports showed
// -----------------------------------------------------------------------------

class hd_tb_err_tile;
  hd_tb_job    job;
  hd_tb_entry  entry;
  int          index;
  int          slot      = -1;
  int unsigned source_lo;
  int unsigned source_hi;

  // regions inside the slot
  longint      coef_end;
  longint      code_end;
  longint      table_end;

  // first clock of each kind of traffic
  longint      first[string];

  function bit seen(string kind, longint at = -1);
    return first.exists(kind) && (at < 0 || first[kind] <= at);
  endfunction

  function void mark(string kind, longint at);
    if (!first.exists(kind)) first[kind] = at;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------

class hd_tb_tests_err extends hd_tb_tests;
  hd_tb_observer observer;
  hd_tb_err_tile tiles     [$];
  int            classified;
  int            first_slot;

  localparam int ResOk       = 0;
  localparam int ResRefused  = 1;
  localparam int ResAReadErr = 2;
  localparam int ResAWriteErr = 3;
  localparam int ResBReadErr = 4;
  localparam int ResBWriteErr = 5;
  localparam int ResOutFull  = 6;
  localparam int ResCoefOvf  = 7;
  localparam int ResAborted  = 8;

  function new(hd_tb_env env, int seed);
    super.new(env, seed);
    observer = new(env.apb_vif, env.a_vif, env.b_vif, env.a_monitor, env.b_monitor);
  endfunction

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function bit [31:0] irq_mask(bit done, bit error, bit halted, bit space = 0);
    return (done ? hd_tb_regs::mask(M_IRQ_DONE) : 0) | (error ? hd_tb_regs::mask(M_IRQ_ERROR) : 0) |
        (halted ? hd_tb_regs::mask(M_IRQ_HALTED) : 0) | (space ? hd_tb_regs::mask(M_IRQ_SPACE) : 0);
  endfunction

  task read_state(output int busy, output int halted, output int queued, output int held);
    bit [31:0] state;
    env.regs.read(REG_STATE, state);
    busy   = hd_tb_regs::field(F_STATE_BUSY, state);
    halted = hd_tb_regs::field(F_STATE_HALTED, state);
    queued = hd_tb_regs::field(F_STATE_QUEUE_COUNT, state);
    held   = hd_tb_regs::field(F_STATE_STATUS_COUNT, state);
  endtask

  task command(hd_tb_mask_e name);
    env.regs.write(REG_CTRL, hd_tb_regs::mask(name));
  endtask

  // One-tile image of its own, placed in DRAM and ready to submit
  function hd_tb_job single_job(string name, int width, int height, int precision = 12,
                                int levels = 3, int cb = 4,
                                hd_tb_image_kind_e kind = IMG_NOISE);
    hd_tb_job job = lossless_job(name, 1, precision, 0, levels, cb, cb);
    hd_tb_job jobs[$];
    one_tile(job, env.rng.range(0, 40), env.rng.range(0, 40), width, height);
    env.gen.place_image(job, env.gen.make_image(job, kind, 200.0), env.mem);
    env.gen.expand(job, jobs);
    return jobs[0];
  endfunction

  // Slot regions of the job the model predicted last
  function void take_layout(hd_tb_err_tile tile);
    hd_model_pkg::hd_model_tile model_tile = env.model.model.tile;
    longint blocks = model_tile.blocks.size();
    tile.coef_end  = blocks * model_tile.coef_entry;
    tile.code_end  = tile.coef_end + blocks * model_tile.code_entry;
    tile.table_end = tile.code_end + blocks * model_tile.table_entry;
    tile.source_lo = tile.job.comp[0].base;
    tile.source_hi = tile.job.comp[0].base +
        tile.job.comp[0].stride * (tile.job.ysiz - tile.job.yosiz) + 64;
  endfunction

  function void new_run();
    tiles.delete();
    classified = observer.events.size();
    first_slot = -1;
    observer.clear_abort();
    env.dram_cfg.triggers.delete();
    env.dram_cfg.error_storm = 0;
    env.dram_cfg.respond_from.delete();
    env.dram_cfg.pair_cycle = -1;
    env.dram_cfg.stall_port = "";
  endfunction

  task submit_tiles(hd_tb_job jobs[$]);
    foreach (jobs[i]) begin
      hd_tb_err_tile tile = new();
      tile.job   = jobs[i];
      tile.index = tiles.size();
      env.submit(jobs[i], tile.entry);
      take_layout(tile);
      tiles.push_back(tile);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Traffic of each tile, named from the DRAM areas of its descriptor
  // ---------------------------------------------------------------------------

  function int slot_of(int unsigned addr);
    if (addr < env.work_base || addr >= env.work_base + 3 * env.slot_size) return -1;
    return (addr - env.work_base) / env.slot_size;
  endfunction

  // A slot belongs to the latest tile of that slot whose pixels were read,
  // because the front stage reads nothing for a tile until its slot is free.
  function int slot_owner(int slot, longint at);
    int owner = -1;
    foreach (tiles[t]) if (tiles[t].slot == slot && tiles[t].seen("pixel", at)) owner = t;
    return owner;
  endfunction

  function void classify();
    while (classified < observer.events.size()) begin
      hd_tb_port_event seen = observer.events[classified++];
      int              slot = slot_of(seen.addr);
      int              owner = -1;
      string           kind;
      longint          offset;

      if (seen.port == "a" && !seen.write && seen.id == 0) begin
        foreach (tiles[t])
        if (seen.addr + 16 > tiles[t].source_lo && seen.addr < tiles[t].source_hi) owner = t;
        if (owner >= 0) tiles[owner].mark("pixel", seen.cycle);
        continue;
      end
      if (seen.port == "b" && seen.write && seen.id == 16) begin
        foreach (tiles[t])
        if (seen.addr >= tiles[t].job.out_addr &&
            seen.addr < tiles[t].job.out_addr + tiles[t].job.out_cap)
          owner = t;
        if (owner >= 0) begin
          tiles[owner].mark("output", seen.cycle);
          tiles[owner].mark("packet", seen.cycle);
        end
        continue;
      end
      if (slot < 0) continue;

      // slots are used in turn from the first one written
      if (first_slot < 0 && seen.port == "a" && seen.write) begin
        first_slot = slot;
        foreach (tiles[t]) tiles[t].slot = (first_slot + t) % 3;
      end
      owner = slot_owner(slot, seen.cycle);
      if (owner < 0) continue;
      offset = seen.addr - env.work_base - slot * env.slot_size;
      if (seen.port == "a") kind = seen.write ? "coef_write" : "fetch";
      else if (seen.write) kind = (offset < tiles[owner].code_end) ? "lane_code" : "lane_table";
      else if (seen.id == 0) kind = "rate";
      else kind = (offset < tiles[owner].code_end) ? "packet_code" : "packet_table";
      tiles[owner].mark(kind, seen.cycle);
      if (kind == "fetch" || kind == "lane_code" || kind == "lane_table")
        tiles[owner].mark("coding", seen.cycle);
      if (kind == "packet_code" || kind == "packet_table") tiles[owner].mark("packet", seen.cycle);
    end
  endfunction

  // Waits until a tile shows traffic of a kind; false if it never does
  task wait_kind(int index, string kind, output bit reached, input longint limit = 400_000);
    longint start = env.cycle;
    reached = 0;
    while (env.cycle - start < limit) begin
      classify();
      if (tiles[index].seen(kind)) begin
        reached = 1;
        return;
      end
      env.last_progress = env.cycle;
      env.wait_cycles(1);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Error injection by client
  // ---------------------------------------------------------------------------

  function hd_tb_error_trigger client_trigger(string client, hd_tb_err_tile tile, bit [1:0] resp);
    hd_tb_error_trigger trigger = new();
    int unsigned slot_base = env.work_base + tile.slot * env.slot_size;
    trigger.resp  = resp;
    trigger.skip  = env.rng.range(1, 3);
    trigger.beat  = env.rng.chance(50) ? -1 : env.rng.range(0, 15);
    trigger.id_lo = 0;
    trigger.id_hi = 0;
    case (client)
      "pixel": begin
        trigger.port = "a";
        trigger.lo   = tile.source_lo;
        trigger.hi   = tile.source_hi;
      end
      "coef_write": begin
        trigger.port     = "a";
        trigger.on_write = 1;
        trigger.lo       = slot_base;
        trigger.hi       = slot_base + tile.coef_end;
      end
      "fetch": begin
        trigger.port  = "a";
        trigger.id_lo = 1;
        trigger.id_hi = 1;
        trigger.lo    = slot_base;
        trigger.hi    = slot_base + tile.coef_end;
      end
      "lane_code", "lane_table": begin
        trigger.port     = "b";
        trigger.on_write = 1;
        trigger.id_hi    = 15;
        trigger.lo       = slot_base + (client == "lane_code" ? tile.coef_end : tile.code_end);
        trigger.hi       = slot_base + (client == "lane_code" ? tile.code_end : tile.table_end);
        trigger.skip     = env.rng.range(0, 3);
      end
      "rate": begin
        trigger.port = "b";
        trigger.lo   = slot_base + tile.code_end;
        trigger.hi   = slot_base + tile.table_end;
      end
      "packet_code", "packet_table": begin
        trigger.port  = "b";
        trigger.id_lo = 1;
        trigger.id_hi = 1;
        trigger.lo    = slot_base + (client == "packet_code" ? tile.coef_end : tile.code_end);
        trigger.hi    = slot_base + (client == "packet_code" ? tile.code_end : tile.table_end);
        trigger.skip  = env.rng.range(0, 3);
      end
      "output": begin
        trigger.port     = "b";
        trigger.on_write = 1;
        trigger.id_lo    = 16;
        trigger.id_hi    = 16;
        trigger.lo       = tile.job.out_addr;
        trigger.hi       = tile.job.out_addr + tile.job.out_cap;
        trigger.skip     = env.rng.range(0, 2);
      end
      default: hd_tb_report::error({"unknown client ", client});
    endcase
    return trigger;
  endfunction

  function int client_result(string client);
    case (client)
      "pixel", "fetch": return ResAReadErr;
      "coef_write": return ResAWriteErr;
      "rate", "packet_code", "packet_table": return ResBReadErr;
      default: return ResBWriteErr;
    endcase
  endfunction

  // The faulting tile from the table of the interface datasheet, with
  // "given to a stage" read as the first traffic of that stage
  function int fault_tile(string client, longint at, int completed, int owner);
    int pick = -1;
    case (client)
      "pixel": foreach (tiles[t]) if (tiles[t].seen("pixel", at)) pick = t;
      "coef_write": pick = owner;
      "fetch", "lane_code", "lane_table":
      foreach (tiles[t])
      if (pick < 0 && t >= completed && !tiles[t].seen("rate", at) && !tiles[t].seen("packet", at))
        pick = t;
      "rate": foreach (tiles[t]) if (tiles[t].seen("rate", at)) pick = t;
      default: foreach (tiles[t]) if (tiles[t].seen("packet", at)) pick = t;
    endcase
    if (pick < completed) pick = completed;
    return pick;
  endfunction

  // ---------------------------------------------------------------------------
  // Abort checks shared by errors and commands
  // ---------------------------------------------------------------------------

  // Polls STATE until the queue halts. BUSY must read set all the way.
  task wait_halt(string what);
    int busy, halted, queued, held;
    longint start = env.cycle;
    forever begin
      read_state(busy, halted, queued, held);
      env.last_progress = env.cycle;
      if (halted) break;
      if (!busy)
        hd_tb_report::error($sformatf("%s: STATE.BUSY clear during the abort, before the halt", what));
      if (env.cycle - start > 200_000) begin
        hd_tb_report::error($sformatf("%s: queue not halted 200,000 clocks after the abort", what));
        return;
      end
    end
    if (busy) hd_tb_report::error($sformatf("%s: STATE.BUSY set with STATE.HALTED", what));
  endtask

  // Pops every entry. Leading OK entries are tiles that completed before the
  // abort. The rest are the abort's entries, oldest first.
  task abort_entries(string what, int fault, int fault_result, output int completed,
                     output int aborted, input int unsigned fault_bytes = 0, int fault_flags = 0);
    hd_tb_status status;
    completed = 0;
    aborted   = 0;
    forever begin
      int          index;
      int unsigned bytes;
      env.pop_status(status);
      if (!status.valid) break;
      index = completed + aborted;
      if (index >= tiles.size()) begin
        hd_tb_report::error({what, ": status entry beyond the tiles submitted: ", status.describe()});
        break;
      end
      if (status.result == ResOk && aborted == 0 && index != fault) begin
        completed++;
        env.scoreboard.complete(status);
        continue;
      end

      // The faulting tile is settled only now, because it depends on which
      // tiles had completed before the abort.
      if (aborted == 0 && fault >= 0 && fault < completed) fault = completed;
      tiles[index].job.expect_result = (index == fault) ? fault_result : ResAborted;
      tiles[index].job.expect_flags  = (index == fault) ? fault_flags : 0;
      bytes = (index == fault) ? fault_bytes : 0;
      if (status.bytes != bytes)
        hd_tb_report::error($sformatf("%s: entry of tile %0d holds %0d bytes, expected %0d", what,
                                      index, status.bytes, bytes));
      aborted++;
      env.scoreboard.complete(status);
    end
  endtask

  // Everything the datasheet says about an abort, once the queue halted
  task check_abort(string what, int completed, int aborted, int queued_before);
    int     busy, halted, queued, held;
    bit [31:0] data;
    int     active = 0;

    if (aborted < 1 || aborted > 3)
      hd_tb_report::error($sformatf("%s: %0d entries written by the abort, expected 1 to 3", what,
                                    aborted));
    foreach (tiles[t])
    if (t >= completed + aborted && (tiles[t].first.size() > 0))
      hd_tb_report::error($sformatf(
                          "%s: tile %0d moved data but got no status entry from the abort",
                          what,
                          t
                          ));

    // drained ports, nothing issued late
    if (env.a_monitor.open_count() + env.b_monitor.open_count() != 0 ||
        env.a_slave.outstanding() + env.b_slave.outstanding() != 0)
      hd_tb_report::error($sformatf(
                          "%s: %0d bursts open on the ports after the halt",
                          what,
                          env.a_monitor.open_count() + env.b_monitor.open_count()
                          ));
    // counted without ending the run, so the later checks still report
    foreach (observer.late_addresses[i])
      hd_tb_report::late_error({what, ": address issued after the abort: ", observer.late_addresses[i]});
    if (observer.abort_cycle >= 0) begin
      if (observer.first_irq < 0)
        hd_tb_report::error({what, ": IRQ never rose after the abort"});
      else if (observer.first_irq < observer.abort_cycle + 9)
        hd_tb_report::error($sformatf(
                            "%s: first abort entry written %0d clocks after the start, before eight",
                            what,
                            observer.first_irq - 1 - observer.abort_cycle
                            ));
      else if (observer.open_at_irq != 0)
        hd_tb_report::error($sformatf(
                            "%s: abort entry written with %0d bursts still open",
                            what,
                            observer.open_at_irq
                            ));
    end

    // queue halted with the rest still in it
    read_state(busy, halted, queued, held);
    if (!halted || busy || held != 0 || queued != tiles.size() - completed - aborted)
      hd_tb_report::error($sformatf(
                          "%s: STATE busy %0d halted %0d queue %0d status %0d, expected 0 1 %0d 0",
                          what,
                          busy,
                          halted,
                          queued,
                          held,
                          tiles.size() - completed - aborted
                          ));
    env.regs.read(REG_IRQ_STATUS, data);
    if ((data & irq_mask(1, 1, 1)) != irq_mask(1, 1, 1))
      hd_tb_report::error($sformatf("%s: IRQ_STATUS 0x%08h after the abort", what, data));
    if (env.apb_vif.irq !== 1'b1) hd_tb_report::error({what, ": IRQ low after the abort"});

    // halted with descriptors queued: the work area stays locked
    if (queued > 0) begin
      env.regs.write(REG_WORK_BASE, 32'h0, 1);
      expect_value(REG_WORK_BASE, env.work_base, {what, ": WORK_BASE written while queued"});
    end
    command(M_CTRL_ABORT);
    read_state(busy, halted, queued, held);
    if (!halted || busy || held != 0)
      hd_tb_report::error($sformatf("%s: ABORT while halted changed STATE", what));
  endtask

  // RESUME runs the queued tiles, FLUSH drops them; a new tile must then match
  task after_abort(string what, bit resume);
    int         busy, halted, queued, held;
    bit  [31:0] data;
    hd_tb_job   next [$];
    hd_tb_entry done [$];

    env.regs.write(REG_IRQ_STATUS, 32'hf);
    env.regs.write(REG_IRQ_ENABLE, irq_mask(1, 0, 0));
    if (resume) begin
      command(M_CTRL_RESUME);
      read_state(busy, halted, queued, held);
      if (halted) hd_tb_report::error({what, ": still halted after RESUME"});
      env.collect();
    end else begin
      int bursts = env.a_slave.read_bursts + env.b_slave.read_bursts;
      command(M_CTRL_FLUSH);
      env.wait_cycles(200);
      read_state(busy, halted, queued, held);
      if (busy || halted || queued != 0 || held != 0)
        hd_tb_report::error($sformatf(
                            "%s: STATE busy %0d halted %0d queue %0d status %0d after FLUSH",
                            what,
                            busy,
                            halted,
                            queued,
                            held
                            ));
      env.regs.read(REG_STAT_INFO, data);
      if (data != 0) hd_tb_report::error($sformatf("%s: STAT_INFO 0x%08h after FLUSH", what, data));
      if (env.a_slave.read_bursts + env.b_slave.read_bursts != bursts)
        hd_tb_report::error({what, ": reads issued after FLUSH"});
      env.scoreboard.pending.delete();
    end

    next.push_back(single_job({what, "_next"}, 32, 24));
    env.run_jobs(next, done);
    if (done.size() != 1 || !done[0].done || done[0].status.result != ResOk)
      hd_tb_report::error({what, ": the job after the abort did not complete with OK"});
  endtask

  // ---------------------------------------------------------------------------
  // Error response on one client in the middle of a tile
  // ---------------------------------------------------------------------------

  task test_err_axi();
    string              client = "pixel";
    int                 target = 1;
    bit [1:0]           resp;
    bit                 resume;
    bit                 storm = $test$plusargs("storm");
    bit                 reached;
    hd_tb_job           jobs     [$];
    hd_tb_error_trigger trigger;
    int                 fault, owner, completed, aborted;
    string              what;

    void'($value$plusargs("client=%s", client));
    resp   = $test$plusargs("decerr") ? 2'b11 : 2'b10;
    resume = !$test$plusargs("flush");
    what   = $sformatf("%s %s", client, resp == 2'b11 ? "DECERR" : "SLVERR");

    env.init();
    new_run();
    env.regs.write(REG_IRQ_ENABLE, irq_mask(0, 1, 1));
    for (int i = 0; i < 5; i++) jobs.push_back(single_job($sformatf("err_%s_%0d", client, i), 32, 32));
    submit_tiles(jobs);

    wait_kind(0, "coef_write", reached);
    if (!reached) begin
      hd_tb_report::error({what, ": first tile wrote no coefficients"});
      return;
    end
    trigger = client_trigger(client, tiles[target], resp);
    env.dram_cfg.triggers.push_back(trigger);
    observer.watch_errors = 1;
    hd_tb_report::info($sformatf("%s: error armed on tile %0d, slot %0d, skip %0d beat %0d", what,
                                 target, tiles[target].slot, trigger.skip, trigger.beat));

    while (!trigger.fired) begin
      classify();
      env.last_progress = env.cycle;
      env.wait_cycles(1);
      if (env.scoreboard.pending.size() == 0 || env.cycle > env.max_cycles - 1000) begin
        hd_tb_report::error({what, ": the client issued no matching burst, scenario not reached"});
        return;
      end
    end
    hd_tb_report::info($sformatf("%s: error on %s burst id %0d 0x%08h at clock %0d", what,
                                 trigger.port, trigger.id, trigger.addr, trigger.cycle));
    while (observer.abort_cycle < 0) env.wait_cycles(1);
    if (storm) env.dram_cfg.error_storm = 1;

    wait_halt(what);
    env.dram_cfg.error_storm = 0;
    classify();
    owner = slot_owner(slot_of(trigger.addr), observer.abort_cycle);
    fault = fault_tile(client, observer.abort_cycle, 0, owner);
    abort_entries(what, fault, client_result(client), completed, aborted);
    hd_tb_report::info($sformatf("%s: %0d tiles completed before the abort, %0d ended by it", what,
                                 completed, aborted));
    check_abort(what, completed, aborted, 0);
    after_abort(client, resume);
  endtask

  // ---------------------------------------------------------------------------
  // Software abort in one stage of a tile
  // ---------------------------------------------------------------------------

  task test_err_abort();
    string    stage = "front";
    int       target = 1;
    bit       reached;
    bit       resume = !$test$plusargs("flush");
    hd_tb_job jobs[$];
    int       completed, aborted;
    longint   hold_end = -1;
    string    kind;

    void'($value$plusargs("stage=%s", stage));
    case (stage)
      "front":   kind = "pixel";
      "coding":  kind = "fetch";
      "rate":    kind = "rate";
      "packet":  kind = "packet";
      "held":    kind = "output";
      default:   hd_tb_report::error({"unknown stage ", stage});
    endcase

    env.init();
    new_run();
    env.regs.write(REG_IRQ_ENABLE, irq_mask(0, 1, 1));
    for (int i = 0; i < 5; i++) jobs.push_back(single_job($sformatf("abort_%s_%0d", stage, i), 32, 32));
    submit_tiles(jobs);

    wait_kind(target, kind, reached);
    if (!reached) begin
      hd_tb_report::error({"abort ", stage, ": tile never reached the stage"});
      return;
    end
    if (stage == "held") begin
      // port B stops taking write data and answering for 3,000 clocks
      hold_end = env.b_slave.cycle + 3000;
      env.dram_cfg.stall_port   = "b";
      env.dram_cfg.stall_period = 1 << 30;
      env.dram_cfg.stall_length = int'(hold_end);
      env.dram_cfg.respond_from["b"] = hold_end;
      env.wait_cycles(env.rng.range(20, 200));
    end else env.wait_cycles(env.rng.range(0, 40));
    classify();
    hd_tb_report::info($sformatf("abort in the %s stage of tile %0d", stage, target));
    observer.watch_ctrl = 1;
    command(M_CTRL_ABORT);

    wait_halt({"abort ", stage});
    if (hold_end >= 0 && env.b_slave.cycle < hold_end)
      hd_tb_report::error($sformatf("abort held: halted %0d clocks before port B answered",
                                    hold_end - env.b_slave.cycle));
    env.dram_cfg.stall_port = "";
    classify();
    abort_entries({"abort ", stage}, -1, ResAborted, completed, aborted);
    hd_tb_report::info($sformatf("abort %s: %0d tiles completed before it, %0d ended by it", stage,
                                 completed, aborted));
    check_abort({"abort ", stage}, completed, aborted, 0);
    after_abort({"abort_", stage}, resume);
  endtask

  // ---------------------------------------------------------------------------
  // Error responses on both ports in one clock
  // ---------------------------------------------------------------------------

  task test_err_pair();
    hd_tb_job jobs[$];
    bit       reached;
    longint   at;
    int       completed, aborted, fault;
    string    name;

    env.init();
    new_run();
    env.regs.write(REG_IRQ_ENABLE, irq_mask(0, 1, 1));
    for (int i = 0; i < 5; i++) jobs.push_back(single_job($sformatf("pair_%0d", i), 32, 32));
    submit_tiles(jobs);
    wait_kind(1, "pixel", reached);
    wait_kind(0, "lane_code", reached);
    if (!reached) begin
      hd_tb_report::error("pair: coding never started, scenario not reached");
      return;
    end

    // hold both ports, then release an A read beat and a B response together
    at = env.a_slave.cycle + 300;
    env.dram_cfg.respond_from["a"] = at;
    env.dram_cfg.respond_from["b"] = at;
    env.dram_cfg.pair_cycle        = at;
    env.dram_cfg.pair_read_port    = "a";
    env.dram_cfg.pair_write_port   = "b";
    env.dram_cfg.pair_resp         = $test$plusargs("decerr") ? 2'b11 : 2'b10;
    observer.watch_errors          = 1;
    env.wait_cycles(400);
    if (!env.dram_cfg.pair_seen.exists("ar") || !env.dram_cfg.pair_seen.exists("bb")) begin
      hd_tb_report::error($sformatf("pair: only %0d of the two error responses were given, scenario not reached",
                                    env.dram_cfg.pair_seen.size()));
      return;
    end
    env.dram_cfg.pair_cycle = -1;
    wait_halt("pair");
    classify();

    // port A wins; the client of its beat names the faulting tile
    name = "";
    foreach (observer.error_cycles[i])
    if (observer.error_cycles[i] == observer.abort_cycle && observer.error_names[i].substr(0, 0) == "a")
      name = observer.error_names[i];
    hd_tb_report::info({"pair: port A error on ", name});
    fault = fault_tile(name == "a read id 0" ? "pixel" : "fetch", observer.abort_cycle, 0, -1);
    abort_entries("pair", fault, ResAReadErr, completed, aborted);
    check_abort("pair", completed, aborted, 0);
    after_abort("pair", 1);
  endtask

  // ---------------------------------------------------------------------------
  // Output capacity and coefficient overflow, both abort causes
  // ---------------------------------------------------------------------------

  // Full size of a job's codestream from a model of its own
  function int unsigned full_size(hd_tb_job job);
    hd_tb_ref    probe = new(env.limits);
    hd_tb_job    open_job = job.copy(job.name);
    int          fields  [FIELDS];
    int          words   [DESC_WORDS];
    hd_tb_expect expected;
    probe.set_work_area(env.work_base, env.slot_size);
    open_job.out_cap = 32'h0040_0000;
    open_job.to_fields(fields);
    hd_tb_desc_pack(fields, words);
    expected = probe.predict(open_job, words, env.mem);
    return expected.bytes.size();
  endfunction

  task test_err_out_full();
    hd_tb_job     jobs [$];
    int           completed, aborted;
    int unsigned  cap;
    int unsigned  guard_lo;
    byte unsigned got  [$];
    string        what = "out_full";

    env.init();
    new_run();
    env.regs.write(REG_IRQ_ENABLE, irq_mask(0, 1, 1));
    for (int i = 0; i < 4; i++) jobs.push_back(single_job($sformatf("out_full_%0d", i), 32, 32));

    // a capacity of about half the tile, not a multiple of 16
    cap = full_size(jobs[1]) / 2 + env.rng.range(1, 15);
    jobs[1].out_cap = cap;
    guard_lo = jobs[1].out_addr + cap;
    env.mem.fill(jobs[1].out_addr, cap, 8'h00);
    env.mem.fill(guard_lo, 512, 8'ha5);
    submit_tiles(jobs);
    if (tiles[1].entry.expected.result != ResOutFull) begin
      hd_tb_report::error($sformatf("%s: model gives result %0d for a capacity of %0d bytes", what,
                                    tiles[1].entry.expected.result, cap));
      return;
    end
    hd_tb_report::info($sformatf("%s: tile 1 capacity %0d bytes", what, cap));

    wait_halt(what);
    classify();

    // flags of an OUT_FULL entry: the coding and rate flags and MAIN_HEADER
    abort_entries(what, 1, ResOutFull, completed, aborted, cap,
                  tiles[1].entry.expected.flags & 8'h07);
    check_abort(what, completed, aborted, 0);

    env.mem.read_bytes(jobs[1].out_addr, cap, got);
    foreach (got[i])
    if (got[i] != tiles[1].entry.expected.bytes[i]) begin
      hd_tb_report::error($sformatf("%s: output byte %0d is 0x%02h, model 0x%02h", what, i, got[i],
                                    tiles[1].entry.expected.bytes[i]));
      break;
    end
    env.mem.read_bytes(guard_lo, 512, got);
    foreach (got[i])
    if (got[i] != 8'ha5) begin
      hd_tb_report::error($sformatf("%s: byte %0d past OUT_CAP was written", what, cap + i));
      break;
    end
    after_abort(what, 1);
  endtask

  // A period-4 pattern that meets every 5/3 low-pass tap with its own sign
  // lifts LL past Mb with one guard bit.
  task test_err_coef_overflow();
    hd_tb_job jobs[$];
    hd_tb_job job;
    hd_tb_job expanded[$];
    int       completed, aborted;
    string    what = "coef_overflow";

    env.init();
    new_run();
    env.regs.write(REG_IRQ_ENABLE, irq_mask(0, 1, 1));
    jobs.push_back(single_job("coef_0", 32, 32));
    job = lossless_job("coef_1", 1, 16, 0, 1, 4, 4);
    job.comp[0].guard = 1;
    one_tile(job, 0, 0, 16, 16);
    env.gen.place_image(job, env.gen.make_image(job, IMG_ZERO), env.mem);
    for (int y = 0; y < 16; y++)
    for (int x = 0; x < 16; x++)
    env.mem.write_half(job.sample_addr(0, x, y),
                       (((x % 4) == 2) == ((y % 4) == 2)) ? 16'hffff : 16'h0000);
    env.gen.expand(job, expanded);
    jobs.push_back(expanded[0]);
    for (int i = 2; i < 4; i++) jobs.push_back(single_job($sformatf("coef_%0d", i), 32, 32));
    submit_tiles(jobs);
    if (tiles[1].entry.expected.result != ResCoefOvf) begin
      hd_tb_report::error($sformatf("%s: model gives result %0d, scenario not reached", what,
                                    tiles[1].entry.expected.result));
      return;
    end

    wait_halt(what);
    classify();
    abort_entries(what, 1, ResCoefOvf, completed, aborted);
    check_abort(what, completed, aborted, 0);
    after_abort(what, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Events that end one tile only
  // ---------------------------------------------------------------------------

  // Worst-case blocks for the code-byte bound: 4x4 blocks at odd origins,
  // full-scale 16-bit noise, terminate-all with segmentation symbols
  task test_err_area();
    hd_tb_job   jobs [$];
    hd_tb_entry done [$];
    int         styles[3] = '{8'h24, 8'h3f, 8'h25};

    env.init();
    foreach (styles[i]) begin
      hd_tb_job job = lossless_job($sformatf("area_%0d", i), 1, 16, 0, 2, 2, 2);
      hd_tb_job expanded[$];
      job.comp[0].style = styles[i];
      job.comp[0].guard = 1;
      one_tile(job, 2 * env.rng.range(0, 20) + 1, 2 * env.rng.range(0, 20) + 1, 40, 28);
      env.gen.place_image(job, env.gen.make_image(job, IMG_NOISE, 30000.0), env.mem);
      env.gen.expand(job, expanded);
      jobs.push_back(expanded[0]);
    end
    env.run_jobs(jobs, done);
    foreach (done[i])
    if (done[i].expected.flags & 8'h02)
      hd_tb_report::error($sformatf("area: model reports AREA_OVERFLOW on %s", done[i].job.name));
  endtask

  // A first-layer budget below the 14 bytes of SOT and SOD, between two
  // ordinary tiles that must go on
  task test_err_budget();
    hd_tb_job   jobs [$];
    hd_tb_entry done [$];

    env.init();
    env.regs.write(REG_IRQ_ENABLE, irq_mask(1, 1, 1));
    for (int i = 0; i < 3; i++) jobs.push_back(single_job($sformatf("budget_%0d", i), 32, 24));
    jobs[1].layers    = 2;
    jobs[1].budget[0] = env.rng.range(1, 13);
    env.run_jobs(jobs, done);
    if (!(done[1].expected.flags & 8'h01))
      hd_tb_report::error("budget: model does not report BUDGET_IMPOSSIBLE, scenario not reached");
  endtask

  // ---------------------------------------------------------------------------
  // Every refusal reason, with its status entry and interrupt
  // ---------------------------------------------------------------------------

  function hd_tb_job refusal_job(int reason);
    hd_tb_job job = single_job($sformatf("refuse_%02h", reason), 16, 16, 8, 1, 4, IMG_SMOOTH);
    case (reason)
      1: job.ncomp = 0;
      2: job.comp[0].precision = 17;
      3: job.comp[0].levels = env.limits.levels_max + 1;
      4: job.comp[0].xcb = 1;
      5: job.comp[0].guard = 0;
      6: job.xsiz = job.xosiz;
      7: begin
        job.xsiz  = job.xosiz + 1100;
        job.xtsiz = 1100;
        job.count_tiles();
      end
      8: job.mct = 1;
      9: job.comp[0].ppx[1] = 0;
      10: begin
        one_tile(job, 0, 0, 1024, 68);
        job.comp[0].levels = 0;
        job.comp[0].xcb    = 2;
        job.comp[0].ycb    = 2;
      end
      11: begin
        one_tile(job, 0, 0, 36, 452);
        job.ncomp = 4;
        for (int c = 0; c < 4; c++) begin
          env.gen.set_comp(job, c, 8, 0, 0, 2, 2);
          job.comp[c].base   = job.comp[0].base;
          job.comp[c].stride = 128;
          job.comp[c].ppx[0] = 15;
          job.comp[c].ppy[0] = 2;
        end
      end
      12: begin
        job.comp[0].irreversible = 1;
        job.comp[0].step_exp[0]  = 31;
      end
      13: job.comp[0].roi_shift = 35;
      14: ;
      15: begin
        job.prog     = 3;
        job.tp_split = 1;
      end
      16, 17: ;
      18: job.layers = 0;
      19: begin
        job.comp[0].precision    = 4;
        job.comp[0].guard        = 1;
        job.comp[0].irreversible = 1;
        job.comp[0].step_exp[0]  = 21;
      end
      default: ;
    endcase
    job.expect_result = ResRefused;
    job.expect_flags  = reason;
    return job;
  endfunction

  // Waits for the head of the status queue to be valid; false on time-out
  task wait_entry(output bit valid, input int limit = 20_000);
    bit [31:0] data;
    valid = 0;
    for (int i = 0; i < limit; i += 8) begin
      env.regs.read(REG_STAT_INFO, data);
      if (hd_tb_regs::field(F_STAT_VALID, data)) begin
        valid = 1;
        return;
      end
      env.wait_cycles(4);
    end
  endtask

  task refuse_one(hd_tb_job job, int reason);
    hd_tb_entry  entry;
    hd_tb_status status;
    bit [31:0]   data;
    bit          valid;
    int          reads = env.a_slave.read_bursts + env.b_slave.read_bursts;
    int          writes = env.a_slave.write_bursts + env.b_slave.write_bursts;

    env.regs.write(REG_IRQ_STATUS, 32'hf);
    env.submit(job, entry);
    if (entry.expected.result != ResRefused || entry.expected.flags != reason)
      hd_tb_report::error($sformatf("refuse: model gives result %0d reason 0x%02h for reason 0x%02h",
                                    entry.expected.result, entry.expected.flags, reason));
    wait_entry(valid);
    if (!valid) begin
      hd_tb_report::error($sformatf("refuse 0x%02h: no status entry", reason));
      return;
    end

    // DONE and ERROR are raised together
    env.regs.read(REG_IRQ_STATUS, data);
    if ((data & irq_mask(1, 1, 1, 1)) != irq_mask(1, 1, 0))
      hd_tb_report::error($sformatf("refuse 0x%02h: IRQ_STATUS 0x%08h", reason, data));
    if (env.apb_vif.irq !== 1'b1) hd_tb_report::error($sformatf("refuse 0x%02h: IRQ low", reason));
    env.pop_status(status);
    env.scoreboard.complete(status);
    if (env.a_slave.read_bursts + env.b_slave.read_bursts != reads ||
        env.a_slave.write_bursts + env.b_slave.write_bursts != writes)
      hd_tb_report::error($sformatf("refuse 0x%02h: AXI traffic from a refused job", reason));
    // irq follows the cleared cause one clock after the write
    env.regs.write(REG_IRQ_STATUS, irq_mask(1, 1, 0));
    env.wait_cycles(2);
    if (env.apb_vif.irq !== 1'b0) hd_tb_report::error($sformatf("refuse 0x%02h: IRQ high after the clear", reason));
  endtask

  // Moves a refused job to tile column k of a wider image, so that its
  // entry is told apart from the tiles it overtakes.
  function void move_to_column(hd_tb_job job, int column);
    int width = job.xtsiz;
    job.xsiz     = job.xtosiz + (column + 1) * width;
    job.tile_col = column;
    job.count_tiles();
  endfunction

  task test_err_refuse_all();
    hd_tb_job   jobs  [$];
    hd_tb_job   image [$];
    hd_tb_job   base;
    hd_tb_entry done  [$];

    env.init();
    env.regs.write(REG_IRQ_ENABLE, irq_mask(1, 1, 0));
    for (int reason = 1; reason <= 19; reason++) begin
      case (reason)
        14: begin
          // a slot of 256 bytes holds no tile
          env.regs.write(REG_SLOT_SIZE, 256);
          env.model.set_work_area(env.work_base, 256);
          refuse_one(refusal_job(reason), reason);
          env.set_work_area();
        end
        16: begin
          // the second tile of an image with another precision
          base = lossless_job("siz_change", 1, 8, 0, 1, 4, 4);
          env.gen.tiled(base, 16, 16, 2, 1);
          env.gen.place_image(base, env.gen.make_image(base, IMG_SMOOTH), env.mem);
          env.gen.expand(base, image);
          jobs.delete();
          jobs.push_back(image[0]);
          env.run_jobs(jobs, done);
          base = image[1].copy("siz_change.t1p");
          base.comp[0].precision = 9;
          base.expect_result = ResRefused;
          base.expect_flags  = reason;
          refuse_one(base, reason);
          jobs.delete();
          jobs.push_back(image[1]);
          env.run_jobs(jobs, done);
        end
        17: begin
          // a later tile once the image has ended
          base = image[1].copy("no_main");
          base.expect_result = ResRefused;
          base.expect_flags  = reason;
          refuse_one(base, reason);
        end
        default: refuse_one(refusal_job(reason), reason);
      endcase
    end

    // refusals between tiles in flight leave those tiles alone
    jobs.delete();
    jobs.push_back(single_job("refuse_between_0", 48, 32));
    jobs.push_back(refusal_job(2));
    jobs.push_back(refusal_job(15));
    jobs.push_back(single_job("refuse_between_1", 48, 32));
    jobs.push_back(refusal_job(18));
    move_to_column(jobs[1], 1);
    move_to_column(jobs[2], 2);
    move_to_column(jobs[4], 3);
    env.regs.write(REG_IRQ_ENABLE, irq_mask(1, 0, 0));
    env.run_jobs(jobs, done);
  endtask

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  // Register values after reset from the table of the interface datasheet
  task check_reset_state(string what);
    bit      [31:0] data;
    bit             slverr;
    hd_tb_apb_event access;
    hd_tb_reg_e     zeros[] = '{
        REG_STATE,
        REG_STAT_INFO,
        REG_STAT_BYTES,
        REG_STAT_FLAGS,
        REG_IRQ_STATUS,
        REG_IRQ_ENABLE,
        REG_WORK_BASE,
        REG_SLOT_SIZE,
        REG_PERF_CODING,
        REG_PERF_LANE_BUSY,
        REG_PERF_MQ_ACTIVE,
        REG_PERF_TILES
    };
    foreach (zeros[i]) expect_value(zeros[i], 0, what);
    for (int word = 0; word < DESC_WORDS; word++) begin
      env.apb.read(hd_tb_regs::offset(REG_DESC, word), data, slverr);
      if (data != 0 || slverr) begin
        hd_tb_report::error($sformatf("%s: DESC[%0d] reads 0x%08h", what, word, data));
        break;
      end
    end

    // the cycle counter runs from the first clock after reset
    env.regs.read(REG_PERF_CYCLES, data);
    env.wait_cycles(1);
    access = observer.last_access(hd_tb_regs::offset(REG_PERF_CYCLES));
    if (access == null || longint'(data) > access.done - observer.release_cycle + 1 ||
        longint'(data) + 2 < access.setup - observer.release_cycle)
      hd_tb_report::error($sformatf("%s: PERF_CYCLES reads %0d, %0d clocks after reset", what, data,
                                    access == null ? -1 : access.setup - observer.release_cycle));
    if (env.apb_vif.irq !== 1'b0) hd_tb_report::error({what, ": IRQ high after reset"});
  endtask

  // No AXI address for some clocks: a reset stops every tile
  task expect_quiet(string what, int clocks);
    int bursts = env.a_slave.read_bursts + env.a_slave.write_bursts +
        env.b_slave.read_bursts + env.b_slave.write_bursts;
    env.wait_cycles(clocks);
    if (env.a_slave.read_bursts + env.a_slave.write_bursts + env.b_slave.read_bursts +
        env.b_slave.write_bursts != bursts)
      hd_tb_report::error({what, ": AXI addresses after reset with no job submitted"});
  endtask

  // After a reset: empty work area refuses, no main header refuses a later
  // tile, then a new image runs
  task after_reset(string what);
    hd_tb_job   jobs [$];
    hd_tb_entry done [$];
    hd_tb_job   later;

    env.read_build();
    env.model.set_work_area(0, 0);
    env.regs.write(REG_IRQ_ENABLE, irq_mask(1, 0, 0));
    jobs.push_back(single_job({what, "_no_slot"}, 16, 16));
    jobs[0].expect_result = ResRefused;
    jobs[0].expect_flags  = 8'h0e;
    env.run_jobs(jobs, done);

    env.set_work_area();
    later = single_job({what, "_later"}, 16, 16);
    later.first_tile    = 0;
    later.expect_result = ResRefused;
    later.expect_flags  = 8'h11;
    jobs.delete();
    jobs.push_back(later);
    jobs.push_back(single_job({what, "_new"}, 48, 32));
    env.run_jobs(jobs, done);
  endtask

  task test_err_reset();
    string    stage = "front";
    string    kind;
    int       target = 1;
    bit       reached;
    hd_tb_job jobs[$];
    string    what;

    void'($value$plusargs("stage=%s", stage));
    case (stage)
      "front":  kind = "pixel";
      "coding": kind = "lane_code";
      "rate": begin
        kind   = "rate";
        target = 0;
      end
      "packet": begin
        kind   = "packet_table";
        target = 0;
      end
      "output": begin
        kind   = "output";
        target = 0;
      end
      default: hd_tb_report::error({"unknown stage ", stage});
    endcase
    what = {"reset in ", stage};

    env.init();
    new_run();
    for (int i = 0; i < 4; i++) jobs.push_back(single_job($sformatf("reset_%s_%0d", stage, i), 32, 32));
    submit_tiles(jobs);
    wait_kind(target, kind, reached);
    if (!reached) begin
      hd_tb_report::error({what, ": stage never reached"});
      return;
    end
    if (stage != "output") env.wait_cycles(env.rng.range(0, 30));
    hd_tb_report::info($sformatf(
                       "%s: %0d port A and %0d port B bursts open",
                       what,
                       env.a_slave.outstanding(),
                       env.b_slave.outstanding()
                       ));
    env.reset(env.rng.range(1, 4));

    // an access in the first clock after reset
    expect_value(REG_STATE, 0, {what, ", first clock"});
    check_reset_state(what);
    expect_quiet(what, 300);
    after_reset({"reset_", stage});
  endtask

  // Holds an APB transfer open into a reset: write SUBMIT and keep the
  // access phase through the copy, or read ID and reset in its access clock
  task apb_into_reset(bit submit, int hold);
    env.apb.lock.get();
    env.apb_vif.cb.psel    <= 1'b1;
    env.apb_vif.cb.penable <= 1'b0;
    env.apb_vif.cb.pwrite  <= submit;
    env.apb_vif.cb.paddr   <= submit ? hd_tb_regs::offset(REG_SUBMIT) : hd_tb_regs::offset(REG_ID);
    env.apb_vif.cb.pwdata  <= 32'h1;
    env.apb_vif.cb.pstrb   <= submit ? 4'hf : 4'h0;
    @(env.apb_vif.cb);
    env.apb_vif.cb.penable <= 1'b1;
    repeat (hold) begin
      @(env.apb_vif.cb);
      if (env.apb_vif.cb.pready)
        hd_tb_report::error("SUBMIT ended before the reset, scenario not reached");
    end
    env.apb_vif.cb.rst_n <= 1'b0;
    repeat (2) @(env.apb_vif.cb);
    env.apb.idle();
    env.apb.lock.put();
    env.reset(1);
  endtask

  task test_err_reset_state();
    hd_tb_job   jobs [$];
    hd_tb_entry done [$];
    hd_tb_job   job;
    bit         refused;
    int         busy, halted, queued, held;

    // One clock of reset from random initial state. The drive made at time
    // zero only lands on the first edge, so the reset starts one clock later.
    env.wait_cycles(1);
    env.reset(1);
    if (!observer.reset_seen) hd_tb_report::error("one-clock reset: no clock with rst_n low");
    expect_value(REG_STATE, 0, "first clock after a one-clock reset");
    check_reset_state("one-clock reset");

    // reset while a SUBMIT is being copied: the submit is lost
    env.read_build();
    env.set_work_area();
    job = single_job("reset_submit", 32, 24);
    env.regs.stage(job);
    apb_into_reset(1, 3);
    expect_value(REG_STATE, 0, "reset during a SUBMIT");
    check_reset_state("reset during a SUBMIT");
    expect_quiet("reset during a SUBMIT", 300);

    // reset in the access clock of a read
    apb_into_reset(0, 0);
    expect_value(REG_ID, hd_tb_regs::mask(M_ID_VALUE), "reset in a read access");

    // reset while halted: the queue runs again without RESUME
    env.init();
    env.regs.write(REG_IRQ_ENABLE, irq_mask(0, 1, 1));
    for (int i = 0; i < 3; i++) begin
      jobs.push_back(single_job($sformatf("reset_halted_%0d", i), 48, 32));
      void'(env.expect_job(jobs[i]));
      env.regs.submit(jobs[i], refused);
    end
    env.wait_cycles(env.rng.range(200, 2000));
    command(M_CTRL_ABORT);
    wait_halt("reset while halted");
    env.reset(env.rng.range(1, 3));

    // a new job, its first access in the first clock after reset
    env.regs.write(REG_WORK_BASE, env.work_base);
    read_state(busy, halted, queued, held);
    if (busy || halted || queued || held)
      hd_tb_report::error("reset while halted: STATE not cleared");
    env.regs.write(REG_SLOT_SIZE, env.slot_size);
    env.read_build();
    env.model.set_work_area(env.work_base, env.slot_size);
    env.regs.write(REG_IRQ_ENABLE, irq_mask(1, 0, 0));
    jobs.delete();
    jobs.push_back(single_job("reset_halted_new", 48, 32));
    env.run_jobs(jobs, done);
  endtask

  // ---------------------------------------------------------------------------
  // Requests that meet a status write in one clock
  // ---------------------------------------------------------------------------

  // Each run starts from reset with the same stimulus and a fixed-order
  // DRAM, so the status write falls in the same clock every time. The
  // racing access is then swept across that clock.
  longint race_lead;

  task race_start(hd_tb_job jobs[$], int queued);
    hd_tb_apb_event access;
    bit      [31:0] data;
    bit             refused;
    longint         called;

    env.reset();
    env.read_build();
    env.set_work_area();
    env.regs.write(REG_IRQ_ENABLE, irq_mask(1, 0, 0));
    called = observer.cycle;
    env.regs.read(REG_ID, data);
    env.wait_cycles(1);
    access = observer.last_access(hd_tb_regs::offset(REG_ID));
    race_lead = (access == null) ? 0 : access.setup - called;
    for (int i = 0; i < queued; i++) begin
      void'(env.expect_job(jobs[i]));
      env.regs.submit(jobs[i], refused);
      if (refused) hd_tb_report::error($sformatf("race: submit %0d refused", i));
    end
    if (queued == 8) env.regs.stage(jobs[8]);

    // an old entry at the head, with its causes cleared
    if (jobs[0].expect_result == ResRefused) begin
      while (env.apb_vif.irq !== 1'b1) env.wait_cycles(1);
      env.regs.write(REG_IRQ_STATUS, 32'hf);
    end
  endtask

  // Waits until a transfer started now would have its setup clock at target
  task aim(longint target, output bit late);
    late = observer.cycle + race_lead > target;
    while (observer.cycle + race_lead < target) env.wait_cycles(1);
  endtask

  // Clock in which the first status entry after start was written, taken
  // from the DONE interrupt. irq changes one clock after the cause bit, so
  // it is first sampled high two edges after the entry.
  function longint entry_clock(longint start);
    foreach (observer.irq_rises[i]) if (observer.irq_rises[i] > start) return observer.irq_rises[i] - 2;
    return -1;
  endfunction

  task test_err_race();
    string          row = "pop";
    hd_tb_job       jobs [$];
    hd_tb_job       base;
    hd_tb_apb_event access;
    hd_tb_status    status;
    bit      [31:0] data;
    bit             slverr, late;
    longint         start, written, calibrated, clock;
    int             queued, same_clock = 0;
    int             span = 3;

    void'($value$plusargs("row=%s", row));
    void'($value$plusargs("span=%d", span));
    env.dram_cfg.reorder = 0;
    queued = (row == "submit") ? 8 : (row == "abort") ? 3 : 1;
    for (int i = 0; i < queued + 1; i++) jobs.push_back(single_job($sformatf("race_%s_%0d", row, i), 16, 16));
    if (row == "pop_old") begin
      // a refused descriptor first, so an old entry waits at the head
      jobs.push_front(refusal_job(2));
      move_to_column(jobs[0], 1);
      queued++;
    end

    // calibration run
    race_start(jobs, queued);
    start = observer.release_cycle;
    while (entry_clock(start) < 0 || (row == "pop_old" && observer.irq_rises.size() > 0 &&
           entry_clock(entry_clock(start) + 2) < 0)) begin
      env.wait_cycles(1);
      env.last_progress = env.cycle;
      if (env.cycle - start > 200_000) begin
        hd_tb_report::error({"race ", row, ": no status entry in the calibration run"});
        return;
      end
    end
    calibrated = entry_clock(start) - start;
    if (row == "pop_old") calibrated = entry_clock(entry_clock(start) + 2) - start;
    hd_tb_report::info($sformatf("race %s: status entry written %0d clocks after reset", row, calibrated));

    for (int offset = -span; offset <= span; offset++) begin
      string what = $sformatf("race %s offset %0d", row, offset);
      race_start(jobs, queued);
      start = observer.release_cycle;
      aim(start + calibrated + offset + (row == "read" ? 0 : -1), late);
      if (late) begin
        hd_tb_report::error({what, ": set-up took longer than the status write, scenario not reached"});
        return;
      end
      case (row)
        "pop", "pop_old": env.apb.write(hd_tb_regs::offset(REG_STAT_POP), 1, slverr);
        "read": env.apb.read(hd_tb_regs::offset(REG_STAT_INFO), data, slverr);
        "submit": env.apb.write(hd_tb_regs::offset(REG_SUBMIT), 1, slverr);
        "perf_clear": env.apb.write(hd_tb_regs::offset(REG_PERF_CTRL), hd_tb_regs::mask(M_PERF_CLEAR), slverr);
        "irq_clear": env.apb.write(hd_tb_regs::offset(REG_IRQ_STATUS), irq_mask(1, 0, 0), slverr);
        "abort": env.apb.write(hd_tb_regs::offset(REG_CTRL), hd_tb_regs::mask(M_CTRL_ABORT), slverr);
        default: hd_tb_report::error({"unknown row ", row});
      endcase
      env.wait_cycles(40);
      access = observer.accesses[$];
      written = entry_clock(start);
      if (row == "pop_old") written = entry_clock(written + 2);
      if (row == "abort") written = start + calibrated;
      clock = (row == "read") ? access.setup : (row == "submit") ? access.setup + 1 : access.done;
      if (written < 0) begin
        hd_tb_report::error({what, ": no status entry written"});
        return;
      end
      if (written - start != calibrated && row != "abort")
        hd_tb_report::error($sformatf("%s: entry written at %0d, calibration %0d", what,
                                      written - start, calibrated));
      if (clock == written) same_clock++;
      hd_tb_report::info($sformatf("%s: access clock %0d, entry clock %0d, PSLVERR %0d", what,
                                   clock - start, written - start, slverr));

      case (row)
        "pop": begin
          // an empty-queue pop fails only before the entry exists
          env.regs.read(REG_STAT_INFO, data);
          if (slverr != (clock < written) || hd_tb_regs::field(F_STAT_VALID, data) != (clock < written))
            hd_tb_report::error($sformatf("%s: PSLVERR %0d and head valid %0d", what, slverr,
                                          hd_tb_regs::field(F_STAT_VALID, data)));
          env.regs.read(REG_PERF_TILES, data);
          if (data != 1) hd_tb_report::error($sformatf("%s: PERF_TILES reads %0d", what, data));
        end
        "pop_old": begin
          env.regs.read(REG_STAT_INFO, data);
          if (slverr || !hd_tb_regs::field(F_STAT_VALID, data) ||
              hd_tb_regs::field(F_STAT_RESULT, data) != ResOk)
            hd_tb_report::error($sformatf("%s: PSLVERR %0d, head 0x%08h instead of the new entry",
                                          what, slverr, data));
        end
        "read":
        if (hd_tb_regs::field(F_STAT_VALID, data) != (clock > written))
          hd_tb_report::error($sformatf("%s: STAT_INFO 0x%08h read with set-up clock %0d", what,
                                        data, clock - written));
        "submit": begin
          // every tile accepted must still complete
          if (clock >= written && slverr)
            hd_tb_report::error({what, ": SUBMIT refused although the slot was freed"});
          if (!slverr) void'(env.expect_job(jobs[queued]));
          env.collect();
        end
        "perf_clear": begin
          env.regs.read(REG_PERF_TILES, data);
          if (data != (clock < written))
            hd_tb_report::error($sformatf("%s: PERF_TILES reads %0d", what, data));
        end
        "irq_clear": begin
          env.regs.read(REG_IRQ_STATUS, data);
          if (((data & irq_mask(1, 0, 0)) != 0) != (clock <= written))
            hd_tb_report::error($sformatf("%s: IRQ_STATUS 0x%08h", what, data));
        end
        "abort": begin
          wait_halt(what);
          env.pop_status(status);
          if (!status.valid || (status.result == ResOk) != (clock >= written))
            hd_tb_report::error($sformatf("%s: first entry %s, completion %0d clocks from the abort",
                                          what, status.describe(), written - clock));
          command(M_CTRL_FLUSH);
        end
        default: ;
      endcase
      env.scoreboard.pending.delete();
    end
    if (same_clock == 0 && row != "submit")
      hd_tb_report::error({"race ", row, ": no run met the status write in one clock"});
  endtask

  // ---------------------------------------------------------------------------
  // Queue rows of the concurrent-request table
  // ---------------------------------------------------------------------------

  task test_err_queue();
    hd_tb_job       jobs [$];
    hd_tb_entry     done [$];
    hd_tb_apb_event first, second;
    bit      [31:0] data;
    bit             slverr;
    int             busy, halted, queued, held;
    int             completed, aborted;
    bit             refused, reached;

    env.init();
    new_run();
    env.regs.write(REG_IRQ_ENABLE, irq_mask(0, 1, 1));

    // commands while idle are ignored
    command(M_CTRL_ABORT);
    command(M_CTRL_RESUME);
    command(M_CTRL_FLUSH);
    expect_value(REG_STATE, 0, "commands while idle");
    expect_value(REG_IRQ_STATUS, 0, "commands while idle");
    env.apb.write(hd_tb_regs::offset(REG_STAT_POP), 1, slverr);
    if (!slverr) hd_tb_report::error("STAT_POP on an empty queue without PSLVERR");
    expect_value(REG_STATE, 0, "STAT_POP on an empty queue");

    // seven held by a frozen DRAM, then two submits back to back
    for (int i = 0; i < 9; i++) jobs.push_back(single_job($sformatf("queue_%0d", i), 32, 24));
    env.dram_cfg.frozen = 1;
    for (int i = 0; i < 7; i++) begin
      hd_tb_err_tile tile = new();
      tile.job   = jobs[i];
      tile.index = i;
      tile.entry = env.expect_job(jobs[i]);
      take_layout(tile);
      tiles.push_back(tile);
      env.regs.submit(jobs[i], refused);
      if (refused) hd_tb_report::error($sformatf("queue: submit %0d refused", i));
    end
    env.regs.stage(jobs[7]);
    fork
      env.apb.write(hd_tb_regs::offset(REG_SUBMIT), 1, slverr);
      begin
        bit second_error;
        env.apb.write(hd_tb_regs::offset(REG_SUBMIT), 1, second_error);
        if (!second_error) hd_tb_report::error("queue: ninth descriptor accepted on a full queue");
      end
    join
    if (slverr) hd_tb_report::error("queue: eighth descriptor refused");
    begin
      hd_tb_err_tile tile = new();
      tile.job   = jobs[7];
      tile.index = 7;
      tile.entry = env.expect_job(jobs[7]);
      take_layout(tile);
      tiles.push_back(tile);
    end
    env.wait_cycles(1);
    second = observer.last_access(hd_tb_regs::offset(REG_SUBMIT));
    first  = observer.accesses[observer.accesses.size() - 2];
    if (first.done - first.setup > 131)
      hd_tb_report::error($sformatf("queue: SUBMIT held PREADY low for %0d clocks",
                                    first.done - first.setup - 1));
    if (second.setup <= first.done)
      hd_tb_report::error("queue: second SUBMIT started before the first ended");
    read_state(busy, halted, queued, held);
    if (queued != 8 || !busy) hd_tb_report::error($sformatf("queue: %0d queued after the submits", queued));

    // staging after a refused submit, and garbage staged while in flight
    begin
      int fields[FIELDS];
      int words[DESC_WORDS];
      jobs[7].to_fields(fields);
      hd_tb_desc_pack(fields, words);
      for (int word = 0; word < DESC_WORDS; word += 7)
        expect_value(REG_DESC, words[word], "staging after the refused submit", word);
      for (int word = 0; word < DESC_WORDS; word++) begin
        env.apb.write(hd_tb_regs::offset(REG_DESC, word), env.rng.next(), slverr);
      end
      env.regs.staged_known = 0;
    end

    // commands that a running queue ignores
    command(M_CTRL_RESUME);
    command(M_CTRL_FLUSH);
    read_state(busy, halted, queued, held);
    if (queued != 8 || halted) hd_tb_report::error("queue: RESUME or FLUSH acted on a running queue");

    // abort with FLUSH in the same write, then ABORT again while it runs
    env.dram_cfg.frozen = 0;
    env.dram_cfg.respond_from["b"] = env.b_slave.cycle + 4000;
    observer.watch_ctrl = 1;
    wait_kind(0, "lane_code", reached);
    env.regs.write(REG_CTRL, hd_tb_regs::mask(M_CTRL_ABORT) | hd_tb_regs::mask(M_CTRL_FLUSH));
    env.wait_cycles(20);
    command(M_CTRL_ABORT);
    wait_halt("queue");
    classify();
    abort_entries("queue", -1, ResAborted, completed, aborted);
    check_abort("queue", completed, aborted, 0);

    // RESUME and FLUSH together act as FLUSH
    env.regs.write(REG_CTRL, hd_tb_regs::mask(M_CTRL_RESUME) | hd_tb_regs::mask(M_CTRL_FLUSH));
    env.wait_cycles(50);
    read_state(busy, halted, queued, held);
    if (busy || halted || queued != 0)
      hd_tb_report::error($sformatf("queue: STATE busy %0d halted %0d queue %0d after RESUME with FLUSH",
                                    busy, halted, queued));
    env.scoreboard.pending.delete();
    jobs = jobs[8:8];
    env.regs.write(REG_IRQ_ENABLE, irq_mask(1, 0, 0));
    env.run_jobs(jobs, done);
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------

  virtual task run_extra(string name);
    observer.start();
    case (name)
      "err_axi":   test_err_axi();
      "err_abort": test_err_abort();
      "err_pair":  test_err_pair();
      "err_out_full": test_err_out_full();
      "err_coef_overflow": test_err_coef_overflow();
      "err_area":  test_err_area();
      "err_budget": test_err_budget();
      "err_refuse_all": test_err_refuse_all();
      "err_reset": test_err_reset();
      "err_reset_state": test_err_reset_state();
      "err_race":  test_err_race();
      "err_queue": test_err_queue();
      default:     hd_tb_report::error({"unknown test ", name});
    endcase
  endtask
endclass
