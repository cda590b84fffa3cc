// =============================================================================
// t2_mem.sv
// DRAM model behind one AXI read client
// =============================================================================

module t2_mem
  import hd_pkg::*;
#(
    parameter int unsigned STREAM = 0
) (
    input logic            clk,
    input logic            rst_n,
          hd_axi_rd_if.arb axi,
    input int              stall_pct,
    input int              latency,
    input bit              exact,
    input int              bursts,
    input int unsigned     seed
);

  typedef struct {
    longint unsigned addr;
    int              beats;
    longint          due;
  } burst_t;

  burst_t          queue  [$];
  int              open_bursts;
  int              beat;
  longint          cycle;
  longint unsigned state;

  // xorshift64*, seeded from the test seed and this stream at each reset
  function automatic int unsigned next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return 32'((state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function automatic int unsigned rnd(int unsigned lo, int unsigned hi);
    return lo + (next() % (hi - lo + 1));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      axi.arready <= 1'b0;
      axi.rvalid  <= 1'b0;
      axi.rlast   <= 1'b0;
      axi.rresp   <= 2'b00;
      axi.rdata   <= '0;
      queue.delete();
      open_bursts = 0;
      beat  = 0;
      cycle = 0;
      state = (longint'(seed) + 1) * 64'h9E37_79B9_7F4A_7C15 + 64'(STREAM) * 64'hBF58_476D_1CE4_E5B9;
    end else begin
      cycle++;
      if (axi.arvalid && axi.arready) begin
        burst_t b;
        b.addr  = axi.araddr;
        b.beats = int'(axi.arlen) + 1;
        b.due   = cycle + (exact ? latency : rnd(1, latency));
        // the port's arbiter registers the address, so the memory sees it a
        // clock later
        if (bursts > 0) b.due++;
        if (axi.araddr[3:0] != 0) tb_t2.fail("unaligned AR");
        if (axi.arlen > 8'd15) tb_t2.fail("AR longer than 16 beats");
        if ((axi.araddr & 32'hfff) + b.beats * 16 > 4096) tb_t2.fail("read burst crosses 4 KB");
        queue.push_back(b);
        open_bursts++;
        if (tb_t2.verbose > 3) $display("%0d %m AR %h len %0d", cycle, axi.araddr, axi.arlen);
      end
      if (axi.rvalid && !axi.rready) tb_t2.fail("RREADY low with read data");
      if (axi.rvalid && axi.rlast) open_bursts--;
      axi.rvalid <= 1'b0;
      axi.rlast  <= 1'b0;
      if (queue.size() != 0 && queue[0].due <= cycle && rnd(0, 99) >= stall_pct) begin
        logic [127:0] data;
        for (int i = 0; i < 16; i++) begin
          automatic longint unsigned a = queue[0].addr + 16 * beat + i;
          data[8*i+:8] = tb_t2.mem.exists(a) ? tb_t2.mem[a] : 8'(next());
        end
        axi.rvalid <= 1'b1;
        axi.rdata  <= data;
        axi.rlast  <= (beat == queue[0].beats - 1);
        beat++;
        if (beat == queue[0].beats) begin
          beat = 0;
          void'(queue.pop_front());
        end
      end
      // no more bursts open than the port's arbiter allows a client
      axi.arready <= rnd(0, 99) >= stall_pct && (bursts == 0 || open_bursts < bursts);
    end
  end

endmodule
