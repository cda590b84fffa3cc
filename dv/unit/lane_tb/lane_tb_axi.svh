// =============================================================================
// lane_tb_axi.svh
// AXI write slave memory with random latency
// =============================================================================

typedef struct {
  int unsigned addr;
  int          len;
  int          beat;
} lane_tb_burst_t;

typedef struct {
  logic [AXI_DATA_W-1:0] data;
  logic [AXI_STRB_W-1:0] strb;
  logic                  last;
} lane_tb_beat_t;

class lane_tb_axi;

  virtual hd_axi_wr_if axi;
  lane_tb_rand         rng;

  byte unsigned        mem[int unsigned];
  lane_tb_burst_t      aw_queue           [$];
  lane_tb_beat_t       w_queue            [$];
  longint              b_due              [$];

  // block of each burst, from its address, until its response
  lane_tb_case         aw_owner           [$];
  lane_tb_case         b_owner            [$];

  // settings
  int                  aw_percent;
  int                  w_percent;
  int                  b_latency_max;
  int                  long_stall_percent;
  int                  long_stall_min;
  int                  long_stall_max;

  // state
  longint              cycle;
  int                  stall_left;
  bit                  bvalid;
  int                  outstanding;
  int                  bursts;
  int                  beats;
  int                  long_stalls;
  longint              stall_cycles;
  string               error;

  // write ownership, asked of the environment
  lane_tb_case         owners             [$];

  function new(virtual hd_axi_wr_if axi_in, longint unsigned seed);
    axi = axi_in;
    rng = new(seed, 2);
    aw_percent = 70;
    w_percent = 80;
    b_latency_max = 20;
    long_stall_percent = 0;
    long_stall_min = 1000;
    long_stall_max = 4000;
    void'($value$plusargs("aw_ready=%d", aw_percent));
    void'($value$plusargs("w_ready=%d", w_percent));
    void'($value$plusargs("b_latency=%d", b_latency_max));
    void'($value$plusargs("long_stall=%d", long_stall_percent));
    void'($value$plusargs("long_stall_min=%d", long_stall_min));
    void'($value$plusargs("long_stall_max=%d", long_stall_max));
    reset();
  endfunction

  function void reset();
    aw_queue.delete();
    w_queue.delete();
    b_due.delete();
    aw_owner.delete();
    b_owner.delete();
    cycle = 0;
    stall_left = 0;
    bvalid = 0;
    outstanding = 0;
    error = "";
  endfunction

  function void idle_outputs();
    axi.awready = 1'b0;
    axi.wready  = 1'b0;
    axi.bvalid  = 1'b0;
    axi.bresp   = AXI_RESP_OKAY;
  endfunction

  // ---------------------------------------------------------------------------
  // Drive, in the low phase of the clock
  // ---------------------------------------------------------------------------

  function void drive();
    bit aw_open;
    cycle++;
    if (stall_left > 0) begin
      stall_left--;
      stall_cycles++;
      aw_open = 0;
    end else if (long_stall_percent > 0 && rng.below(1000) < long_stall_percent) begin
      stall_left = rng.range(long_stall_min, long_stall_max);
      long_stalls++;
      aw_open = 0;
    end else begin
      aw_open = rng.chance(aw_percent);
    end
    axi.awready = aw_open;
    axi.wready  = rng.chance(w_percent);
    if (!bvalid && b_due.size() > 0 && b_due[0] <= cycle) bvalid = 1;
    axi.bvalid = bvalid;
    axi.bresp  = (rng.chance(50)) ? AXI_RESP_OKAY : AXI_RESP_EXOKAY;
  endfunction

  function bit long_stall_active();
    return stall_left > 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Sample, just before the rising edge
  // ---------------------------------------------------------------------------

  function void observe();
    lane_tb_burst_t burst;
    lane_tb_beat_t  beat;

    if (axi.bvalid && !axi.bready) fail("BREADY low while BVALID is high");
    if (axi.bvalid && axi.bready) begin
      void'(b_due.pop_front());
      void'(b_owner.pop_front());
      bvalid = 0;
      outstanding--;
    end

    if (axi.awvalid && axi.awready) begin
      burst.addr = axi.awaddr;
      burst.len  = int'(axi.awlen);
      burst.beat = 0;
      if (burst.addr[3:0] != 0) fail($sformatf("AWADDR 0x%08h not 16-byte aligned", burst.addr));
      if (burst.len > 15) fail($sformatf("AWLEN %0d above 15 at 0x%08h", burst.len, burst.addr));
      if ((burst.addr & 32'hFFF) + 16 * (burst.len + 1) > 4096)
        fail($sformatf("burst at 0x%08h of %0d beats crosses 4 KB", burst.addr, burst.len + 1));
      aw_queue.push_back(burst);
      aw_owner.push_back(owner_of(burst.addr));
      outstanding++;
      bursts++;
    end

    if (axi.wvalid && axi.wready) begin
      beat.data = axi.wdata;
      beat.strb = axi.wstrb;
      beat.last = axi.wlast;
      w_queue.push_back(beat);
      beats++;
    end

    // beats meet their bursts in address order
    while (aw_queue.size() > 0 && w_queue.size() > 0) begin
      beat = w_queue.pop_front();
      write_beat(aw_queue[0], beat);
      if (beat.last != (aw_queue[0].beat == aw_queue[0].len))
        fail($sformatf(
             "WLAST %0d on beat %0d of a %0d-beat burst at 0x%08h",
             beat.last,
             aw_queue[0].beat,
             aw_queue[0].len + 1,
             aw_queue[0].addr
             ));
      aw_queue[0].beat++;
      if (aw_queue[0].beat > aw_queue[0].len) begin
        void'(aw_queue.pop_front());
        b_owner.push_back(aw_owner.pop_front());
        b_due.push_back(cycle + rng.range(1, b_latency_max));
      end
    end
  endfunction

  function void write_beat(lane_tb_burst_t burst, lane_tb_beat_t beat);
    int unsigned addr;
    bit          owned;
    for (int i = 0; i < AXI_STRB_W; i++) begin
      if (!beat.strb[i]) continue;
      addr  = burst.addr + 16 * burst.beat + i;
      owned = 0;
      foreach (owners[k]) if (owners[k].holds(addr)) owned = 1;
      if (!owned) fail($sformatf("write of byte 0x%08h outside the areas of the block", addr));
      mem[addr] = beat.data[8*i+:8];
    end
  endfunction

  function void fail(string message);
    if (error == "") error = message;
  endfunction

  function lane_tb_case owner_of(int unsigned addr);
    foreach (owners[k]) if (owners[k].holds(addr)) return owners[k];
    return null;
  endfunction

  // bursts of one block still waiting for their data or their response
  function int open_for(lane_tb_case item);
    int count;
    count = 0;
    foreach (aw_owner[i]) if (aw_owner[i] == item) count++;
    foreach (b_owner[i]) if (b_owner[i] == item) count++;
    return count;
  endfunction

  // bursts with an address or data still to finish, or a response to return
  function bit quiet();
    return outstanding == 0 && aw_queue.size() == 0 && w_queue.size() == 0;
  endfunction

endclass
