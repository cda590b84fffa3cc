// =============================================================================
// hd_tb_dram.svh
// Sparse DRAM model behind the two AXI4 ports
// =============================================================================

// -----------------------------------------------------------------------------
// Knobs
// -----------------------------------------------------------------------------

typedef struct {
  int unsigned lo;
  int unsigned hi;
  bit          on_write;
  bit [1:0]    resp;
} hd_tb_error_range_t;

// One error response on the n-th burst of a client inside an address range
class hd_tb_error_trigger;
  string       port;
  bit          on_write;
  int          id_lo;
  int          id_hi;
  int unsigned lo;
  int unsigned hi;
  int          skip;
  bit    [1:0] resp       = 2'b10;
  int          beat       = -1;

  // the burst that took the error
  bit          fired;
  longint      cycle;
  int          id;
  int unsigned addr;
  int          len;
endclass

class hd_tb_dram_cfg;
  int                 read_latency      = 100;
  int                 read_jitter       = 0;
  int                 write_latency     = 4;
  int                 write_jitter      = 0;
  int                 ar_ready_pct      = 100;
  int                 aw_ready_pct      = 100;
  int                 w_ready_pct       = 100;
  int                 r_gap_pct         = 0;
  int                 b_gap_pct         = 0;
  bit                 reorder           = 1;
  bit                 strict_order      = 0;
  bit                 frozen            = 0;
  string              stall_port        = "";
  int                 stall_period      = 0;
  int                 stall_length      = 0;
  int                 slow_write_id     = -1;
  int                 slow_write_latency = 0;

  // Hold window on one port, from hold_from up to hold_until (slave clocks):
  // write responses of hold_write_id wait, and with hold_ready AWREADY and
  // WREADY stay low
  string              hold_port         = "";
  longint             hold_from         = -1;
  longint             hold_until        = -1;
  int                 hold_write_id     = -1;
  bit                 hold_ready;
  hd_tb_error_range_t errors       [$];
  hd_tb_error_trigger triggers     [$];

  // Error on every response once set, so that late errors meet an abort
  bit                 error_storm;

  // No new response on a port before its respond_from. In clock pair_cycle
  // the R beat of pair_read_port and the B response of pair_write_port
  // carry pair_resp.
  longint             respond_from [string];
  longint             pair_cycle        = -1;
  string              pair_read_port    = "";
  string              pair_write_port   = "";
  bit                 [1:0] pair_resp   = 2'b10;
  longint             pair_seen    [string];

  // random latency and backpressure on every channel
  function void randomize_knobs(hd_tb_rand rng);
    read_jitter   = rng.range(0, 60);
    write_latency = rng.range(1, 20);
    write_jitter  = rng.range(0, 20);
    ar_ready_pct  = rng.range(30, 100);
    aw_ready_pct  = rng.range(30, 100);
    w_ready_pct   = rng.range(30, 100);
    r_gap_pct     = rng.range(0, 50);
    b_gap_pct     = rng.range(0, 50);
  endfunction

  function string describe();
    return $sformatf(
        "latency %0d+%0d write %0d+%0d ready ar %0d aw %0d w %0d%% gaps r %0d b %0d%% %s",
        read_latency,
        read_jitter,
        write_latency,
        write_jitter,
        ar_ready_pct,
        aw_ready_pct,
        w_ready_pct,
        r_gap_pct,
        b_gap_pct,
        strict_order ? "strict" : (reorder ? "reorder" : "oldest")
    );
  endfunction
endclass

// -----------------------------------------------------------------------------
// Memory
// -----------------------------------------------------------------------------

class hd_tb_mem;
  bit [127:0] lines[int unsigned];
  int         pending[int unsigned];

  function bit [127:0] read_line(int unsigned line);
    return lines.exists(line) ? lines[line] : '0;
  endfunction

  function void write_line(int unsigned line, bit [127:0] data, bit [15:0] strb);
    bit [127:0] old = read_line(line);
    for (int i = 0; i < 16; i++) if (strb[i]) old[8*i+:8] = data[8*i+:8];
    lines[line] = old;
  endfunction

  function byte unsigned read_byte(int unsigned addr);
    bit [127:0] data = read_line(addr >> 4);
    return data[8*addr[3:0]+:8];
  endfunction

  function void write_byte(int unsigned addr, byte unsigned value);
    write_line(addr >> 4, {16{value}}, 16'(1) << addr[3:0]);
  endfunction

  function void write_half(int unsigned addr, bit [15:0] value);
    write_byte(addr, value[7:0]);
    write_byte(addr + 1, value[15:8]);
  endfunction

  function void read_bytes(int unsigned addr, int unsigned count, ref byte unsigned bytes[$]);
    bytes.delete();
    for (int unsigned i = 0; i < count; i++) bytes.push_back(read_byte(addr + i));
  endfunction

  function void fill(int unsigned addr, int unsigned count, byte unsigned value);
    for (int unsigned i = 0; i < count; i++) write_byte(addr + i, value);
  endfunction
endclass

// -----------------------------------------------------------------------------
// One AXI4 slave port
// -----------------------------------------------------------------------------

class hd_tb_burst;
  int                  id;
  int unsigned         addr;
  int                  len;
  longint              due;
  longint              order;
  bit          [  1:0] resp;
  int                  error_beat = -1;
  int                  beat;
  bit          [127:0] data     [$];
  bit          [ 15:0] strb     [$];
  bit                  complete;
endclass

class hd_tb_axi_slave;
  string               name;
  virtual hd_tb_axi_if vif;
  hd_tb_mem            mem;
  hd_tb_dram_cfg       cfg;
  hd_tb_rand           rng;

  hd_tb_burst          reads           [$];
  hd_tb_burst          writes          [$];
  hd_tb_burst          orphan_beats;
  hd_tb_burst          r_current;
  hd_tb_burst          b_current;
  longint              cycle;
  longint              order;

  // what is driven now, so handshakes can be seen at the next edge
  bit                  ar_ready;
  bit                  aw_ready;
  bit                  w_ready;
  bit                  r_valid;
  bit                  b_valid;

  // statistics
  int                  read_bursts;
  int                  write_bursts;
  int                  read_beats;
  int                  write_beats;
  int                  error_responses;
  int                  overlap_writes;

  function new(string name, virtual hd_tb_axi_if vif, hd_tb_mem mem, hd_tb_dram_cfg cfg,
               hd_tb_rand rng);
    this.name = name;
    this.vif = vif;
    this.mem = mem;
    this.cfg = cfg;
    this.rng = rng;
    orphan_beats = new();
  endfunction

  function void clear();
    foreach (writes[i]) unmark(writes[i]);
    reads.delete();
    writes.delete();
    orphan_beats = new();
    r_current = null;
    b_current = null;
    ar_ready = 0;
    aw_ready = 0;
    w_ready = 0;
    r_valid = 0;
    b_valid = 0;
  endfunction

  function bit [1:0] error_resp(int unsigned addr, int len, bit on_write);
    foreach (cfg.errors[i]) begin
      hd_tb_error_range_t range = cfg.errors[i];
      if (range.on_write == on_write && addr < range.hi && addr + 16 * (len + 1) > range.lo)
        return range.resp;
    end
    return 2'b00;
  endfunction

  function void apply_triggers(hd_tb_burst burst, bit on_write);
    foreach (cfg.triggers[i]) begin
      hd_tb_error_trigger trigger = cfg.triggers[i];
      if (trigger.fired || trigger.port != name || trigger.on_write != on_write) continue;
      if (burst.id < trigger.id_lo || burst.id > trigger.id_hi) continue;
      if (burst.addr < trigger.lo || burst.addr >= trigger.hi) continue;
      if (trigger.skip > 0) begin
        trigger.skip--;
        continue;
      end
      trigger.fired = 1;
      trigger.cycle = cycle;
      trigger.id    = burst.id;
      trigger.addr  = burst.addr;
      trigger.len   = burst.len;
      burst.resp    = trigger.resp;
      if (trigger.beat >= 0) burst.error_beat = (trigger.beat > burst.len) ? burst.len : trigger.beat;
      return;
    end
  endfunction

  function void mark(hd_tb_burst burst);
    for (int i = 0; i <= burst.len; i++) begin
      int unsigned line = (burst.addr >> 4) + i;
      if (mem.pending.exists(line)) mem.pending[line]++;
      else mem.pending[line] = 1;
    end
  endfunction

  function void unmark(hd_tb_burst burst);
    for (int i = 0; i <= burst.len; i++) begin
      int unsigned line = (burst.addr >> 4) + i;
      if (!mem.pending.exists(line)) continue;
      mem.pending[line] = mem.pending[line] - 1;
      if (mem.pending[line] == 0) mem.pending.delete(line);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Handshakes seen at this edge
  // ---------------------------------------------------------------------------

  function void accept_ar();
    hd_tb_burst burst = new();
    burst.id    = vif.cb.arid;
    burst.addr  = vif.cb.araddr;
    burst.len   = vif.cb.arlen;
    burst.due   = cycle + cfg.read_latency + rng.range(0, cfg.read_jitter);
    burst.order = order++;
    burst.resp  = error_resp(burst.addr, burst.len, 0);
    if (burst.resp == 2'b00) apply_triggers(burst, 0);
    for (int i = 0; i <= burst.len; i++) begin
      int unsigned line = (burst.addr >> 4) + i;
      if (mem.pending.exists(line))
        hd_tb_report::error($sformatf(
                            "%s: read of 0x%08h (id %0d) while a write to it is outstanding",
                            name,
                            line << 4,
                            burst.id
                            ));
    end
    reads.push_back(burst);
    read_bursts++;
  endfunction

  function void accept_aw();
    hd_tb_burst burst = new();
    burst.id    = vif.cb.awid;
    burst.addr  = vif.cb.awaddr;
    burst.len   = vif.cb.awlen;
    burst.order = order++;
    burst.resp  = error_resp(burst.addr, burst.len, 1);
    if (burst.resp == 2'b00) apply_triggers(burst, 1);
    mark(burst);
    if (cfg.slow_write_id >= 0 && burst.id != cfg.slow_write_id)
      foreach (writes[i])
      if (writes[i].id == cfg.slow_write_id && writes[i].complete && writes[i].due > cycle) begin
        overlap_writes++;
        break;
      end
    writes.push_back(burst);
    write_bursts++;
    while (orphan_beats.data.size() > 0 && !burst.complete) begin
      burst.data.push_back(orphan_beats.data.pop_front());
      burst.strb.push_back(orphan_beats.strb.pop_front());
      finish_data(burst);
    end
  endfunction

  function void finish_data(hd_tb_burst burst);
    if (burst.data.size() == burst.len + 1) begin
      burst.complete = 1;
      burst.due = cycle + cfg.write_latency + rng.range(0, cfg.write_jitter);
      if (burst.id == cfg.slow_write_id) burst.due += cfg.slow_write_latency;
    end
  endfunction

  // W beats go to the oldest write still short of data; the monitor flags a
  // beat that arrives before its AW, and the beat is kept for that AW.
  function void accept_w();
    write_beats++;
    foreach (writes[i]) begin
      if (!writes[i].complete) begin
        writes[i].data.push_back(vif.cb.wdata);
        writes[i].strb.push_back(vif.cb.wstrb);
        finish_data(writes[i]);
        return;
      end
    end
    orphan_beats.data.push_back(vif.cb.wdata);
    orphan_beats.strb.push_back(vif.cb.wstrb);
  endfunction

  // ---------------------------------------------------------------------------
  // Response selection
  // ---------------------------------------------------------------------------

  // Oldest of each ID is a candidate; strict mode allows only the oldest of all.
  function int pick(ref hd_tb_burst bursts[$], input bit need_complete);
    int candidates[$];
    bit seen[int];
    foreach (bursts[i]) begin
      hd_tb_burst burst = bursts[i];
      if (seen.exists(burst.id)) continue;
      seen[burst.id] = 1;
      if ((!need_complete || burst.complete) && burst.due <= cycle &&
          !(need_complete && response_held(burst.id)))
        candidates.push_back(i);
      if (cfg.strict_order) break;
    end
    if (candidates.size() == 0) return -1;
    if (!cfg.reorder || cfg.strict_order) return candidates[0];
    return candidates[rng.range(0, candidates.size()-1)];
  endfunction

  function void drive_r();
    bit [1:0] resp;
    if (r_current == null) begin
      int index;
      if (held()) return;
      if (rng.chance(cfg.r_gap_pct)) return;
      index = pick(reads, 0);
      if (index < 0) return;
      r_current = reads[index];
      reads.delete(index);
    end else if (!r_valid && rng.chance(cfg.r_gap_pct)) return;
    vif.cb.rvalid <= 1'b1;
    vif.cb.rid <= 5'(r_current.id);
    vif.cb.rdata <= mem.read_line((r_current.addr >> 4) + r_current.beat);
    resp = (r_current.error_beat < 0 || r_current.error_beat == r_current.beat) ? r_current.resp : 2'b00;
    if (cfg.error_storm) resp = 2'b10;
    if (cycle == cfg.pair_cycle && cfg.pair_read_port == name) begin
      resp = cfg.pair_resp;
      cfg.pair_seen[{name, "r"}] = cycle;
    end
    vif.cb.rresp <= resp;
    vif.cb.rlast <= (r_current.beat == r_current.len);
    r_valid = 1;
  endfunction

  function void drive_b();
    int index;
    if (b_valid) return;
    if (held()) return;
    if (rng.chance(cfg.b_gap_pct)) return;
    index = pick(writes, 1);
    if (index < 0) return;
    b_current = writes[index];
    writes.delete(index);
    unmark(b_current);
    if (cfg.error_storm) b_current.resp = 2'b10;
    if (cycle == cfg.pair_cycle && cfg.pair_write_port == name) begin
      b_current.resp = cfg.pair_resp;
      cfg.pair_seen[{name, "b"}] = cycle;
    end
    if (b_current.resp == 2'b00)
      foreach (b_current.data[i])
      mem.write_line((b_current.addr >> 4) + i, b_current.data[i], b_current.strb[i]);
    else error_responses++;
    vif.cb.bvalid <= 1'b1;
    vif.cb.bid <= 5'(b_current.id);
    vif.cb.bresp <= b_current.resp;
    b_valid = 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Clocked loop
  // ---------------------------------------------------------------------------

  task run();
    forever begin
      @(vif.cb);
      cycle++;
      if (!vif.cb.rst_n) begin
        clear();
        vif.cb.arready <= 1'b0;
        vif.cb.awready <= 1'b0;
        vif.cb.wready  <= 1'b0;
        vif.cb.rvalid  <= 1'b0;
        vif.cb.bvalid  <= 1'b0;
        continue;
      end

      if (vif.cb.arvalid && ar_ready) accept_ar();
      if (vif.cb.awvalid && aw_ready) accept_aw();
      if (vif.cb.wvalid && w_ready) accept_w();
      if (r_valid && vif.cb.rready) begin
        read_beats++;
        if (r_current.resp != 2'b00 && r_current.beat == (r_current.error_beat < 0 ? 0 : r_current.error_beat))
          error_responses++;
        r_current.beat++;
        if (r_current.beat > r_current.len) r_current = null;
        r_valid = 0;
      end
      if (b_valid && vif.cb.bready) begin
        b_current = null;
        b_valid   = 0;
      end

      ar_ready = !cfg.frozen && rng.chance(cfg.ar_ready_pct);
      aw_ready = !cfg.frozen && !write_stalled() && !ready_held() && rng.chance(cfg.aw_ready_pct);
      w_ready  = !cfg.frozen && !write_stalled() && !ready_held() && rng.chance(cfg.w_ready_pct);
      vif.cb.arready <= ar_ready;
      vif.cb.awready <= aw_ready;
      vif.cb.wready  <= w_ready;
      if (!r_valid) vif.cb.rvalid <= 1'b0;
      if (!b_valid) vif.cb.bvalid <= 1'b0;
      if (!cfg.frozen) begin
        drive_r();
        drive_b();
      end
    end
  endtask

  function bit held();
    return cfg.respond_from.exists(name) && cycle < cfg.respond_from[name];
  endfunction

  // Long write stalls on one port, a window at the start of every period
  function bit write_stalled();
    if (cfg.stall_port != name || cfg.stall_period == 0) return 0;
    return (cycle % cfg.stall_period) < cfg.stall_length;
  endfunction

  function bit in_hold();
    return cfg.hold_port == name && cfg.hold_from >= 0 && cycle >= cfg.hold_from &&
        (cfg.hold_until < 0 || cycle < cfg.hold_until);
  endfunction

  function bit response_held(int id);
    return in_hold() && id == cfg.hold_write_id;
  endfunction

  function bit ready_held();
    return in_hold() && cfg.hold_ready;
  endfunction

  function int outstanding();
    return reads.size() + writes.size() + (r_current != null);
  endfunction
endclass
