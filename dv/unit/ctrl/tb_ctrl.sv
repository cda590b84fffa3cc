// =============================================================================
// tb_ctrl.sv
// hd_ctrl testbench with stub stages and APB driver
// =============================================================================

module tb_ctrl;

  import hd_pkg::*;
  import ctrl_model_pkg::*;

  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int unsigned WORK_BASE = 32'h8000_0000;
  localparam int unsigned SLOT_SIZE = 32'h0400_0000;

  // ---------------------------------------------------------------------------
  // Clock, reset and knobs
  // ---------------------------------------------------------------------------

  logic  clk = 1'b0;
  logic  rst_n;
  int    seed;
  string test;
  int    abort_mode;
  int    jobs_wanted;
  int    refuse_pct;
  int    pop_pct;
  bit    far_grid;
  int    cycle = 0;

  always #5 clk = !clk;

  function automatic bit chance(int pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic void fail(string why);
    $display("TEST FAILED: %s (cycle %0d)", why, cycle);
    $fatal(1, why);
  endfunction

  int packet_waits = 0;
  int aborts_done = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (done_packet.valid && !done_packet.ready) packet_waits <= packet_waits + 1;
    if (cycle > WATCHDOG) fail("watchdog");
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  hd_apb_if apb ();
  hd_job_if job_ingest ();
  hd_job_if job_dwt ();
  hd_job_if job_quant ();
  hd_job_if job_sched ();
  hd_job_if job_rate ();
  hd_job_if job_t2 ();
  hd_job_if job_cs ();
  hd_done_if done_front ();
  hd_done_if done_coding ();
  hd_done_if done_rate ();
  hd_done_if done_packet ();

  logic                                irq;
  logic                                flush;
  logic [           3:0]               axi_err_valid;
  logic [           3:0][AXI_ID_W-1:0] axi_err_id;
  logic [           3:0]               axi_idle;
  logic [CODERS_MAX-1:0]               lane_busy;
  logic [CODERS_MAX-1:0]               lane_mq_active;

  hd_ctrl u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .apb           (apb),
      .irq           (irq),
      .job_ingest    (job_ingest),
      .job_dwt       (job_dwt),
      .job_quant     (job_quant),
      .job_sched     (job_sched),
      .job_rate      (job_rate),
      .job_t2        (job_t2),
      .job_cs        (job_cs),
      .done_front    (done_front),
      .done_coding   (done_coding),
      .done_rate     (done_rate),
      .done_packet   (done_packet),
      .flush         (flush),
      .axi_err_valid (axi_err_valid),
      .axi_err_id    (axi_err_id),
      .axi_idle      (axi_idle),
      .lane_busy     (lane_busy),
      .lane_mq_active(lane_mq_active)
  );

  // ---------------------------------------------------------------------------
  // APB driver
  // ---------------------------------------------------------------------------

  int apb_last_waits;

  task automatic apb_access(input bit write, input int unsigned addr, input int unsigned data,
                            input logic [3:0] strb, output int unsigned rdata, output bit err);
    int waits;
    @(negedge clk);
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = write;
    apb.paddr   = 12'(addr);
    apb.pwdata  = data;
    apb.pstrb   = write ? strb : 4'h0;
    apb.pprot   = 3'd0;
    @(negedge clk);
    apb.penable = 1'b1;
    #1;
    waits = 0;
    while (!apb.pready) begin
      @(negedge clk);
      #1;
      waits++;
      if (waits > 200) fail("PREADY stuck low");
    end
    rdata = apb.prdata;
    err = apb.pslverr;
    apb_last_waits = waits;
    @(posedge clk);
    #1;
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
  endtask

  task automatic reg_write(input string name, input int unsigned data, output bit err);
    int unsigned unused;
    apb_access(1'b1, hd_c_const(name), data, 4'hF, unused, err);
  endtask

  task automatic reg_write_ok(input string name, input int unsigned data);
    bit err;
    reg_write(name, data, err);
    if (err) fail({"unexpected PSLVERR on ", name});
  endtask

  task automatic reg_read(input string name, output int unsigned data);
    bit err;
    apb_access(1'b0, hd_c_const(name), 0, 4'h0, data, err);
    if (err) fail({"PSLVERR on read of ", name});
  endtask

  task automatic submit(job_desc job, output bit err);
    int unsigned words  [128];
    int unsigned unused;
    job.words(words);
    for (int i = 0; i < 128; i++) begin
      bit e;
      apb_access(1'b1, hd_c_desc_offset(i), words[i], 4'hF, unused, e);
      if (e) fail("PSLVERR on a staging word");
    end
    reg_write("HD_REG_SUBMIT", 1, err);
    if (!err && apb_last_waits > 130) fail($sformatf("submit took %0d clocks", apb_last_waits));
  endtask

  function automatic int unsigned state_queue(int unsigned value);
    return (value >> 8) & 15;
  endfunction

  function automatic int unsigned state_status(int unsigned value);
    return (value >> 12) & 15;
  endfunction

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------

  typedef struct {
    int     number;
    int     tile;
    int     code;
    int     flags;
    longint bytes;
  } expect_t;

  main_header model_header = new();
  job_desc    unvalidated          [$];
  expect_t    refused_expect       [$];
  expect_t    ok_done              [$];
  expect_t    aborted_expect       [$];
  int         submitted;
  int         started;
  int         completed;
  int         statuses_seen;
  int         reason_hits          [int];

  function automatic void model_submit(job_desc job);
    unvalidated.push_back(job);
    submitted++;
  endfunction

  // The model validates in submission order when the design shows its verdict,
  // so descriptors discarded by FLUSH never reach the main header.
  function automatic job_desc model_next_accepted();
    while (unvalidated.size() != 0) begin
      job_desc job;
      job = unvalidated.pop_front();
      job.reason = job.check(model_header, WORK_BASE, SLOT_SIZE);
      if (job.reason == 0) begin
        job.commit(model_header);
        return job;
      end
      refused_expect.push_back('{job.number, int'(job.tile_index), 1, job.reason, 0});
    end
    return null;
  endfunction

  function automatic void model_next_refused();
    job_desc job;
    if (unvalidated.size() == 0) fail("refusal of no submitted descriptor");
    job = unvalidated.pop_front();
    job.reason = job.check(model_header, WORK_BASE, SLOT_SIZE);
    if (job.reason == 0) begin
      fail($sformatf("descriptor %0d refused, the model accepts it", job.number));
    end
    refused_expect.push_back('{job.number, int'(job.tile_index), 1, job.reason, 0});
  endfunction

  // ---------------------------------------------------------------------------
  // Stub stages
  // ---------------------------------------------------------------------------

  typedef struct {
    hd_token_t tok;
    int        due;
    int        flags;
    int        number;
  } pending_t;

  int        ready_pct = 50;
  int        delay_max = 200;
  bit        stages_hold;
  bit        quant_hold;
  hd_token_t front_seen          [$];
  job_desc   in_flight           [$];
  int        tile_flags          [int];
  int        taken_count         [int];
  pending_t  front_queue         [$];
  pending_t  coding_queue        [$];
  pending_t  rate_queue          [$];
  pending_t  packet_queue        [$];
  int        coding_done_seen    [int];
  int        rate_done_seen      [int];
  bit        rate_busy;
  bit        t2_taken;
  bit        cs_taken;
  int        expected_slot;
  int        ingest_number;
  bit        inject_front_error;
  bit        inject_packet_error;
  int        error_number;
  int        error_code;
  longint    error_bytes;
  int        idle_delay;

  function automatic job_desc desc_of(int number);
    foreach (in_flight[i]) if (in_flight[i].number == number) return in_flight[i];
    return null;
  endfunction

  function automatic void check_job(string unit, hd_job_t job, hd_token_t tok,
                                    hd_slot_layout_t layout, job_desc model);
    longint base;
    if (model == null) fail({unit, ": job for no tile in flight"});
    base = longint'(WORK_BASE) + longint'(tok.slot) * SLOT_SIZE;
    if (job.tile_index != 16'(model.tile_index)) fail({unit, ": tile index"});
    if (job.tx0 != 32'(model.tx0) || job.ty0 != 32'(model.ty0) || job.tx1 != 32'(model.tx1) ||
        job.ty1 != 32'(model.ty1))
      fail($sformatf(
           "%s: tile bounds %0d %0d %0d %0d, model %0d %0d %0d %0d",
           unit,
           job.tx0,
           job.ty0,
           job.tx1,
           job.ty1,
           model.tx0,
           model.ty0,
           model.tx1,
           model.ty1
           ));
    if (job.xsiz != model.siz[0] || job.ncomp != 3'(model.ncomp) ||
        job.out_addr != model.out_addr || job.layers != 5'(model.layers))
      fail({unit, ": descriptor fields"});
    if (job.comp[0].levels != 3'(model.levels[0]) || job.comp[0].xcb != 4'(model.xcb[0]))
      fail({unit, ": component fields"});
    if (layout.base != 32'(base) || layout.blocks != 13'(model.blocks) ||
        layout.coef_stride != 24'(model.coef_entry) ||
        layout.code_stride != 24'(model.code_entry) ||
        layout.table_stride != 24'(model.table_entry) ||
        layout.code_base != 32'(base + model.code_offset) ||
        layout.table_base != 32'(base + model.table_offset))
      fail($sformatf(
           "%s: layout K %0d/%0d A %0d/%0d T %0d/%0d",
           unit,
           layout.blocks,
           model.blocks,
           layout.code_stride,
           model.code_entry,
           layout.table_stride,
           model.table_entry
           ));
  endfunction

  // Front offers: a new token starts a tile
  always @(posedge clk) begin
    if (rst_n && !flush && job_ingest.valid) begin
      bit known;
      known = 0;
      foreach (front_seen[i]) if (front_seen[i] == job_ingest.tok) known = 1;
      if (!known) begin
        job_desc next;
        next = model_next_accepted();
        if (next == null) fail("tile started with no descriptor accepted by the model");
        if (int'(job_ingest.tok.slot) != expected_slot) fail("tile slots not used in turn");
        if (int'(job_ingest.tok.seq) != started % 16) fail("token sequence number");
        // white-box look at the node total of the validated tile
        if (longint'(u_dut.u_check.node_sum) != next.nodes)
          fail($sformatf("node total %0d, model %0d", u_dut.u_check.node_sum, next.nodes));
        next.number   = started;
        expected_slot = (expected_slot + 1) % 3;
        front_seen.push_back(job_ingest.tok);
        if (front_seen.size() > 3) void'(front_seen.pop_front());
        in_flight.push_back(next);
        tile_flags[next.number]  = 0;
        taken_count[next.number] = 0;
        started <= started + 1;
      end
    end
  end

  function automatic int tile_by_token(hd_token_t tok);
    foreach (in_flight[i])
    if (in_flight[i].number % 16 == int'(tok.seq)) return in_flight[i].number;
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      job_ingest.ready  <= 1'b0;
      job_dwt.ready     <= 1'b0;
      job_quant.ready   <= 1'b0;
      job_sched.ready   <= 1'b0;
      job_rate.ready    <= 1'b0;
      job_t2.ready      <= 1'b0;
      job_cs.ready      <= 1'b0;
      done_front.valid  <= 1'b0;
      done_coding.valid <= 1'b0;
      done_rate.valid   <= 1'b0;
      done_packet.valid <= 1'b0;
      front_queue.delete();
      coding_queue.delete();
      rate_queue.delete();
      packet_queue.delete();
      rate_busy <= 1'b0;
      t2_taken  <= 1'b0;
      cs_taken  <= 1'b0;
    end else begin
      int now;
      now = cycle;

      // front units
      begin
        hd_job_if_handshake(job_ingest.valid && job_ingest.ready, "ingest", job_ingest.job,
                            job_ingest.tok, job_ingest.layout, 1);
        hd_job_if_handshake(job_dwt.valid && job_dwt.ready, "dwt", job_dwt.job, job_dwt.tok,
                            job_dwt.layout, 0);
        hd_job_if_handshake(job_quant.valid && job_quant.ready, "quant", job_quant.job,
                            job_quant.tok, job_quant.layout, 0);
        hd_job_if_handshake(job_sched.valid && job_sched.ready, "sched", job_sched.job,
                            job_sched.tok, job_sched.layout, 0);
      end
      job_ingest.ready <= !stages_hold && chance(ready_pct);
      job_dwt.ready    <= !stages_hold && chance(ready_pct);
      job_quant.ready  <= !stages_hold && !quant_hold && chance(ready_pct);
      job_sched.ready  <= !stages_hold && chance(ready_pct);

      // front completion, in order
      if (done_front.valid && done_front.ready) begin
        int number;
        number = tile_by_token(done_front.tok);
        if (done_front.result.code == RES_OK) begin
          coding_queue.push_back('{done_front.tok, now + 1 + int'($urandom % delay_max),
                                 chance(10) ? 2 : 0, number});
        end
        done_front.valid <= 1'b0;
      end else if (!done_front.valid && front_queue.size() != 0 && front_queue[0].due <= now) begin
        pending_t entry;
        entry = front_queue.pop_front();
        done_front.valid       <= 1'b1;
        done_front.tok         <= entry.tok;
        done_front.result      <= '0;
        done_front.result.code <= RES_OK;
        if (inject_front_error) begin
          done_front.result.code <= RES_COEF_OVF;
          inject_front_error = 0;
          error_number = entry.number;
          error_code = RES_COEF_OVF;
          error_bytes = 0;
        end
      end

      // coding completion, in order
      if (done_coding.valid && done_coding.ready) begin
        coding_done_seen[tile_by_token(done_coding.tok)] = 1;
        done_coding.valid <= 1'b0;
      end else if (!done_coding.valid && coding_queue.size() != 0 && coding_queue[0].due <= now)
          begin
        pending_t entry;
        entry = coding_queue.pop_front();
        tile_flags[entry.number] |= entry.flags;
        done_coding.valid        <= 1'b1;
        done_coding.tok          <= entry.tok;
        done_coding.result       <= '0;
        done_coding.result.flags <= 8'(entry.flags);
      end

      // rate
      if (job_rate.valid && job_rate.ready) begin
        int number;
        number = tile_by_token(job_rate.tok);
        if (!coding_done_seen.exists(number)) fail("rate job before coding finished");
        if (rate_busy) fail("rate job while rate busy");
        check_job("rate", job_rate.job, job_rate.tok, job_rate.layout, desc_of(number));
        rate_busy <= 1'b1;
        rate_queue.push_back('{job_rate.tok, now + 1 + int'($urandom % delay_max),
                             chance(20) ? 1 : 0, number});
      end
      job_rate.ready <= !stages_hold && !rate_busy && chance(ready_pct);
      if (done_rate.valid && done_rate.ready) begin
        rate_done_seen[tile_by_token(done_rate.tok)] = 1;
        done_rate.valid <= 1'b0;
        rate_busy       <= 1'b0;
      end else if (!done_rate.valid && rate_queue.size() != 0 && rate_queue[0].due <= now) begin
        pending_t entry;
        entry = rate_queue.pop_front();
        tile_flags[entry.number] |= entry.flags;
        done_rate.valid        <= 1'b1;
        done_rate.tok          <= entry.tok;
        done_rate.result       <= '0;
        done_rate.result.flags <= 8'(entry.flags);
      end

      // packet
      begin
        bit t2_now;
        bit cs_now;
        t2_now = job_t2.valid && job_t2.ready;
        cs_now = job_cs.valid && job_cs.ready;
        if (t2_now) begin
          int number;
          number = tile_by_token(job_t2.tok);
          if (!rate_done_seen.exists(number)) fail("packet job before rate finished");
          check_job("t2", job_t2.job, job_t2.tok, job_t2.layout, desc_of(number));
        end
        if (cs_now) begin
          int number;
          number = tile_by_token(job_cs.tok);
          check_job("cs", job_cs.job, job_cs.tok, job_cs.layout, desc_of(number));
        end
        if ((t2_taken || t2_now) && (cs_taken || cs_now)) begin
          int number;
          number = tile_by_token(job_cs.tok);
          packet_queue.push_back('{job_cs.tok, now + 1 + int'($urandom % delay_max),
                                 chance(50) ? 4 : 8, number});
          t2_taken <= 1'b0;
          cs_taken <= 1'b0;
        end else begin
          t2_taken <= t2_taken || t2_now;
          cs_taken <= cs_taken || cs_now;
        end
      end
      job_t2.ready <= !stages_hold && chance(ready_pct);
      job_cs.ready <= !stages_hold && chance(ready_pct);
      if (done_packet.valid && done_packet.ready) begin
        int number;
        number = tile_by_token(done_packet.tok);
        if (done_packet.result.code == RES_OK) begin
          ok_done.push_back('{number, int'(desc_of(number).tile_index), 0,
                            tile_flags[number] | int'(done_packet.result.flags),
                            longint'(done_packet.result.bytes)});
          foreach (in_flight[i]) begin
            if (in_flight[i].number == number) begin
              in_flight.delete(i);
              break;
            end
          end
          completed <= completed + 1;
        end
        done_packet.valid <= 1'b0;
      end else if (!done_packet.valid && packet_queue.size() != 0 && packet_queue[0].due <= now)
          begin
        pending_t entry;
        entry = packet_queue.pop_front();
        done_packet.valid        <= 1'b1;
        done_packet.tok          <= entry.tok;
        done_packet.result.code  <= RES_OK;
        done_packet.result.flags <= 8'(entry.flags);
        done_packet.result.bytes <= 32'(entry.number * 1000 + int'($urandom % 1000));
        if (inject_packet_error) begin
          inject_packet_error = 0;
          done_packet.result.code  <= RES_OUT_FULL;
          done_packet.result.bytes <= 32'd4096;
          error_number = entry.number;
          error_code   = RES_OUT_FULL;
          error_bytes  = 4096;
        end
      end
    end
  end

  // Records a front hand-off and starts the front stage when all four took it
  function automatic void hd_job_if_handshake(bit fire, string unit, hd_job_t job, hd_token_t tok,
                                              hd_slot_layout_t layout, bit is_ingest);
    int number;
    if (!fire) return;
    number = tile_by_token(tok);
    if (number < 0) fail({unit, ": token of no tile"});
    check_job(unit, job, tok, layout, desc_of(number));
    if (is_ingest) ingest_number = number;
    taken_count[number]++;
    if (taken_count[number] == 4) begin
      front_queue.push_back('{tok, cycle + 1 + int'($urandom % delay_max), 0, number});
    end
  endfunction

  // Lanes and AXI idle
  always @(posedge clk) begin
    lane_busy      <= CODERS_MAX'($urandom);
    lane_mq_active <= CODERS_MAX'($urandom);
    if (!rst_n) begin
      axi_idle   <= 4'hF;
      idle_delay <= 0;
    end else if (flush) begin
      if (idle_delay < 40) begin
        idle_delay <= idle_delay + 1;
        axi_idle   <= 4'(~(1 << ($urandom % 4)));
      end else begin
        axi_idle <= 4'hF;
      end
    end else begin
      idle_delay <= 0;
      axi_idle   <= 4'hF;
    end
  end

  // ---------------------------------------------------------------------------
  // Status checking
  // ---------------------------------------------------------------------------

  task automatic pop_status(output bit got);
    int unsigned info;
    int unsigned bytes;
    int unsigned flags;
    int          code;
    int          tile;
    reg_read("HD_REG_STAT_INFO", info);
    got = hd_c_stat_valid(info);
    if (!got) return;
    reg_read("HD_REG_STAT_BYTES", bytes);
    reg_read("HD_REG_STAT_FLAGS", flags);
    reg_write_ok("HD_REG_STAT_POP", 1);
    code = hd_c_stat_result(info);
    tile = hd_c_stat_tile(info);
    statuses_seen++;
    if (code == hd_c_const("HD_RES_REFUSED")) begin
      expect_t e;
      if (refused_expect.size() == 0) model_next_refused();
      e = refused_expect.pop_front();
      reason_hits[int'(flags)]++;
      if (int'(flags) != e.flags || tile != e.tile)
        fail($sformatf(
             "refusal reason %0d tile %0d, model %0d tile %0d", flags, tile, e.flags, e.tile));
    end else if (code == hd_c_const("HD_RES_OK")) begin
      expect_t e;
      if (ok_done.size() == 0) fail("OK status for no completed tile");
      e = ok_done.pop_front();
      if (tile != e.tile || longint'(bytes) != e.bytes || int'(flags) != e.flags)
        fail($sformatf(
             "OK status tile %0d bytes %0d flags %0h, expected %0d %0d %0h",
             tile,
             bytes,
             flags,
             e.tile,
             e.bytes,
             e.flags
             ));
    end else begin
      bit found;
      found = 0;
      foreach (aborted_expect[i]) begin
        if (!found && aborted_expect[i].tile == tile && aborted_expect[i].code == code) begin
          if (bytes != 32'(aborted_expect[i].bytes)) fail("byte count of an aborted tile");
          aborted_expect.delete(i);
          found = 1;
        end
      end
      if (!found) fail($sformatf("unexpected status code %0d for tile %0d", code, tile));
    end
  endtask

  task automatic drain_status();
    bit got;
    do pop_status(got); while (got);
  endtask

  // ---------------------------------------------------------------------------
  // Job generation
  // ---------------------------------------------------------------------------

  int unsigned image            [8];
  int unsigned grid_x;
  int unsigned grid_y;
  int unsigned image_comps;
  int unsigned image_depth;
  int unsigned image_signed;
  int          image_tiles_left;
  int          image_index;
  int          job_count;

  function automatic void new_image();
    int unsigned xt, yt, xo, yo, xto, yto;
    xt = 32 + $urandom % 400;
    yt = 32 + $urandom % 400;
    xo = $urandom % 600;
    yo = $urandom % 600;
    xto = xo - ($urandom % ((xo < xt - 1) ? xo + 1 : xt));
    yto = yo - ($urandom % ((yo < yt - 1) ? yo + 1 : yt));
    grid_x = 2 + $urandom % 5;
    grid_y = 2 + $urandom % 5;
    image = '{
        xto + (grid_x - 1) * xt + 1 + $urandom % xt,
        yto + (grid_y - 1) * yt + 1 + $urandom % yt,
        xo,
        yo,
        xt,
        yt,
        xto,
        yto
    };
    if (far_grid) begin
      far_axis(xt, grid_x, image[0], image[2], image[6]);
      far_axis(yt, grid_y, image[1], image[3], image[7]);
    end
    image_comps = 1 + $urandom % 4;
    image_depth = 1 + $urandom % 16;
    image_signed = $urandom % 2;
    image_tiles_left = 1 + $urandom % 4;
    image_index = 0;
  endfunction

  // Moves one axis of an image anywhere on the 32-bit grid: at its top, just
  // below a multiple of 2^16, or at a random place.
  function automatic void far_axis(int unsigned tile_size, int unsigned tiles,
                                   output int unsigned size, output int unsigned offset,
                                   output int unsigned tile_offset);
    longint span;
    longint top;
    longint start;
    span = longint'(tiles - 1) * tile_size + 1 + $urandom % tile_size;
    top  = 64'hFFFF_FFFF - span;
    case ($urandom % 3)
      0: start = top;
      1: begin
        start = (longint'(1 + $urandom % 16'hFFFF) << 16) - $urandom % 4096;
        if (start > top) start = top;
      end
      default: start = {$urandom, $urandom} % (top + 1);
    endcase
    tile_offset = 32'(start);
    offset      = 32'(start + $urandom % tile_size);
    size        = 32'(start + span);
  endfunction

  function automatic job_desc next_job(bit allow_refusal);
    job_desc job;
    if (image_tiles_left == 0) new_image();
    job = new();
    job.make_valid(image, grid_x, grid_y, image_comps, image_depth, image_signed, image_index);
    job.first_tile = (image_index == 0);
    image_index++;
    image_tiles_left--;
    job.last_tile = (image_tiles_left == 0);
    job.number = job_count++;
    if (allow_refusal && chance(refuse_pct)) mutate(job);
    return job;
  endfunction

  function automatic void mutate(job_desc job);
    case ($urandom % 16)
      0:  job.ncomp = ($urandom % 2) ? 0 : 5 + $urandom % 3;
      1:  job.precision[$urandom%4] = 17 + $urandom % 10;
      2:  job.levels[$urandom%job.ncomp] = 6 + $urandom % 2;
      3:  job.xcb[0] = ($urandom % 2) ? 1 : 7;
      4:  job.guard[0] = 0;
      5:  job.tiles_x = job.tiles_x + 1;
      6:  job.siz[4] = 2000;
      7:  job.mct = 1;
      8:  job.ppx[0][1] = 0;
      9:  job.roi_shift[0] = 1 + $urandom % 40;
      10: job.layers = ($urandom % 2) ? 0 : 17;
      11: begin
        job.budget[0] = 5000;
        job.budget[1] = 10;
      end
      12: begin
        job.prog     = 3;
        job.tp_split = 1;
      end
      13: begin
        job.irrev[0] = 1;
        job.step_exp[0][0] = 31;
      end
      14: job.first_tile = 0;
      default: begin
        job.xcb[0] = 2;
        job.ycb[0] = 2;
        job.siz[4] = 1024;
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
    repeat (cycles) @(negedge clk);
    unvalidated.delete();
    refused_expect.delete();
    ok_done.delete();
    aborted_expect.delete();
    in_flight.delete();
    front_seen.delete();
    coding_done_seen.delete();
    rate_done_seen.delete();
    model_header = new();
    expected_slot = 0;
    started = 0;
    completed = 0;
    rst_n = 1'b1;
  endtask

  task automatic check_reset_values();
    int unsigned value;
    reg_read("HD_REG_ID", value);
    if (value != hd_c_const("HD_ID_VALUE")) fail("ID");
    reg_read("HD_REG_STATE", value);
    if (value != 0) fail($sformatf("STATE after reset %08x", value));
    reg_read("HD_REG_IRQ_STATUS", value);
    if (value != 0) fail("IRQ_STATUS after reset");
    reg_read("HD_REG_STAT_INFO", value);
    if (value != 0) fail("STAT_INFO after reset");
    reg_read("HD_REG_WORK_BASE", value);
    if (value != 0) fail("WORK_BASE after reset");
    reg_read("HD_REG_PERF_TILES", value);
    if (value != 0) fail("PERF_TILES after reset");
    if (irq) fail("irq after reset");
  endtask

  task automatic set_work_area();
    reg_write_ok("HD_REG_WORK_BASE", WORK_BASE);
    reg_write_ok("HD_REG_SLOT_SIZE", SLOT_SIZE);
  endtask

  task automatic wait_idle(int limit);
    int unsigned value;
    int          tries;
    tries = 0;
    do begin
      repeat (50) @(posedge clk);
      drain_status();
      reg_read("HD_REG_STATE", value);
      tries++;
      if (tries > limit) fail($sformatf("encoder did not go idle, STATE %08x", value));
    end while ((value & 3) != 0 || state_queue(
        value
    ) != 0);
    drain_status();
  endtask

  task automatic test_regs();
    int unsigned value;
    int unsigned unused;
    bit          err;

    // access in the first cycle after reset
    apb_access(1'b0, hd_c_const("HD_REG_ID"), 0, 0, value, err);
    if (value != hd_c_const("HD_ID_VALUE") || err) fail("ID in the first cycle after reset");
    check_reset_values();
    reg_read("HD_REG_BUILD", value);
    if (value != (32'h0001_0000 | (5 << 12) | (6 << 8) | 16)) fail($sformatf("BUILD %08x", value));

    // unmapped and read-only addresses
    apb_access(1'b0, 12'h0F0, 0, 0, value, err);
    if (value != 0 || err) fail("unmapped read");
    apb_access(1'b1, 12'h0F0, 32'hFFFF_FFFF, 4'hF, unused, err);
    if (err) fail("unmapped write");
    reg_write("HD_REG_ID", 32'h1234_5678, err);
    reg_read("HD_REG_ID", value);
    if (err || value != hd_c_const("HD_ID_VALUE")) fail("write to ID");

    // staging words and strobes
    apb_access(1'b1, hd_c_desc_offset(127), 32'h1122_3344, 4'hF, unused, err);
    apb_access(1'b1, hd_c_desc_offset(127), 32'hAABB_CCDD, 4'b0101, unused, err);
    apb_access(1'b0, hd_c_desc_offset(127), 0, 0, value, err);
    if (value != 32'h11BB_33DD) fail($sformatf("partial strobe, read %08x", value));

    // work area alignment
    reg_write_ok("HD_REG_WORK_BASE", 32'h1234_567F);
    reg_read("HD_REG_WORK_BASE", value);
    if (value != 32'h1234_5670) fail("WORK_BASE granularity");
    set_work_area();

    // status pop on empty queue
    reg_write("HD_REG_STAT_POP", 1, err);
    if (!err) fail("STAT_POP on an empty queue gave no PSLVERR");

    // interrupt causes from a refused descriptor
    begin
      job_desc job;
      bit      got;
      new_image();
      job = next_job(0);
      job.ncomp = 0;
      model_submit(job);
      reg_write_ok("HD_REG_IRQ_ENABLE", 0);
      submit(job, err);
      if (err) fail("submit refused");
      repeat (400) @(posedge clk);
      if (irq) fail("irq with causes disabled");
      reg_read("HD_REG_IRQ_STATUS", value);
      if (value != (hd_c_const("HD_IRQ_DONE") | hd_c_const("HD_IRQ_ERROR")))
        fail($sformatf("IRQ_STATUS %0x after a refusal", value));
      reg_write_ok("HD_REG_IRQ_ENABLE", hd_c_const("HD_IRQ_DONE"));
      @(posedge clk);
      #1;
      if (!irq) fail("irq not raised for DONE");
      reg_write_ok("HD_REG_IRQ_STATUS", hd_c_const("HD_IRQ_DONE"));
      @(posedge clk);
      #1;
      if (irq) fail("irq still high after DONE was cleared");
      reg_write_ok("HD_REG_IRQ_ENABLE", hd_c_const("HD_IRQ_ALL"));
      @(posedge clk);
      #1;
      if (!irq) fail("irq not raised for ERROR");
      reg_write_ok("HD_REG_IRQ_STATUS", hd_c_const("HD_IRQ_ALL"));
      reg_read("HD_REG_STATE", value);
      if (state_status(value) != 1) fail("STATUS_COUNT");
      pop_status(got);
      if (!got) fail("status entry missing");
    end

    // counters
    reg_read("HD_REG_PERF_CYCLES", value);
    if (value < 500) fail("PERF_CYCLES");
    reg_read("HD_REG_PERF_TILES", value);
    if (value != 1) fail("PERF_TILES");
    reg_write_ok("HD_REG_PERF_CTRL", 1);
    reg_read("HD_REG_PERF_TILES", value);
    if (value != 0) fail("PERF_TILES after clear");
  endtask

  task automatic test_full();
    int unsigned value;
    bit          err;
    set_work_area();
    reg_write_ok("HD_REG_IRQ_ENABLE", hd_c_const("HD_IRQ_SPACE"));
    stages_hold = 1;
    new_image();
    for (int i = 0; i < 9; i++) begin
      job_desc job;
      job = next_job(0);
      submit(job, err);
      if (i < 8 && err) fail("submit refused before the queue was full");
      if (i == 8 && !err) fail("ninth submit accepted");
      if (!err) model_submit(job);
    end
    reg_read("HD_REG_STATE", value);
    if (state_queue(value) != 8) fail($sformatf("QUEUE_COUNT %0d", state_queue(value)));
    reg_write("HD_REG_WORK_BASE", 0, err);
    if (!err) fail("WORK_BASE written while the queue was full");
    if (irq) fail("SPACE raised early");
    stages_hold = 0;
    while (!irq) @(posedge clk);
    wait_idle(2000);
  endtask

  task automatic test_refuse();
    bit err;
    set_work_area();
    stages_hold = 0;
    for (int m = 0; m < 17; m++) begin
      job_desc job;
      int      reason;
      new_image();
      job = next_job(0);
      if (m < 16) begin
        case (m)
          0: job.ncomp = 0;
          1: job.precision[0] = 0;
          2: job.levels[0] = 6;
          3: job.xcb[0] = 7;
          4: job.guard[0] = 0;
          5: job.tiles_y = job.tiles_y + 1;
          6: job.siz[5] = 1500;
          7: begin
            job.ncomp = 3;
            job.mct = 1;
            job.irrev[0] = 0;
            job.irrev[1] = 1;
          end
          8: job.ppy[0][1] = 0;
          9: begin
            job.xcb[0] = 2;
            job.ycb[0] = 2;
            job.levels[0] = 0;
            job.siz = '{1024, 1024, 0, 0, 1024, 1024, 0, 0};
            job.tiles_x = 1;
            job.tiles_y = 1;
            job.col = 0;
            job.row = 0;
          end
          10: job.roi_shift[0] = 2;
          11: begin
            job.irrev[0] = 1;
            job.mct = 0;
            job.step_exp[0][0] = 31;
            job.guard[0] = 7;
          end
          12: begin
            job.prog = 3;
            job.tp_split = 1;
          end
          13: job.layers = 0;
          14: begin
            job.layers = 4;
            job.budget[0] = 100;
            job.budget[1] = 0;
            job.budget[2] = 50;
          end
          default: job.first_tile = 0;
        endcase
      end else begin
        // The exponent field has five bits, so the precision is kept at 13
        // or below, which also keeps Mb within 30.
        job.irrev[0] = 1;
        job.mct = 0;
        job.guard[0] = 1;
        job.roi_shift[0] = 0;
        job.precision[0] = 1 + $urandom % 13;
        job.step_exp[0][0] = job.precision[0] + 17;
      end
      reason = job.check(model_header, WORK_BASE, SLOT_SIZE);
      if (reason == 0) fail($sformatf("mutation %0d not refused by the model", m));
      $display("mutation %0d refused with reason %0d", m, reason);
      model_submit(job);
      submit(job, err);
      if (err) fail("submit refused");
      wait_idle(100);
      if (refused_expect.size() != 0 || unvalidated.size() != 0) fail("refusal status missing");
    end
  endtask

  task automatic run_traffic(int count, bit allow_refusal, int abort_at);
    bit          err;
    int          sent;
    int unsigned value;
    sent = 0;
    while (sent < count) begin
      job_desc job;
      reg_read("HD_REG_STATE", value);
      if (state_queue(value) < 8) begin
        job = next_job(allow_refusal);
        model_submit(job);
        submit(job, err);
        if (err) fail("submit refused with room in the queue");
        sent++;
      end else begin
        repeat (20) @(posedge clk);
      end
      // A slow reader lets the status queue fill, so completions must wait.
      if (chance(pop_pct)) drain_status();
      // An abort needs a tile in flight, so it is retried after later submits.
      if (abort_at != 0 && sent >= abort_at) begin
        bit aborted;
        run_abort(aborted);
        if (aborted) abort_at = 0;
      end
    end
  endtask

  task automatic run_abort(output bit aborted);
    int unsigned value;
    int          limit;
    aborted = 0;
    limit   = 0;
    while (started == completed && limit < 2000) begin
      @(posedge clk);
      limit++;
    end
    if (started == completed) return;
    case (abort_mode)
      2: begin
        @(negedge clk);
        axi_err_valid[0] = 1'b1;
        axi_err_id[0]    = '0;
        error_number     = ingest_number;
        error_code       = RES_AXI_A_READ;
        error_bytes      = 0;
        @(negedge clk);
        axi_err_valid[0] = 1'b0;
      end
      3: inject_front_error = 1;
      4: inject_packet_error = 1;
      default: begin
        error_number = -1;
        reg_write_ok("HD_REG_CTRL", hd_c_const("HD_CTRL_ABORT"));
      end
    endcase
    limit = 0;
    while (!flush && limit < 50000) begin
      @(posedge clk);
      limit++;
    end
    // An injected error needs a tile at that stage, so fall back to the command.
    if (!flush) begin
      inject_front_error  = 0;
      inject_packet_error = 0;
      error_number        = -1;
      reg_read("HD_REG_STATE", value);
      if ((value & hd_c_const("HD_STATE_BUSY")) == 0) return;
      reg_write_ok("HD_REG_CTRL", hd_c_const("HD_CTRL_ABORT"));
      while (!flush) @(posedge clk);
    end
    aborts_done++;
    aborted = 1;
    // every started tile that has not completed is reported
    @(negedge clk);
    if (error_number >= 0 && in_flight.size() != 0) begin
      bit present;
      present = 0;
      foreach (in_flight[i]) if (in_flight[i].number == error_number) present = 1;
      if (!present) error_number = in_flight[0].number;
    end
    foreach (in_flight[i]) begin
      int code;
      longint bytes;
      code  = hd_c_const("HD_RES_ABORTED");
      bytes = 0;
      if (in_flight[i].number == error_number) begin
        code  = error_code;
        bytes = error_bytes;
      end
      aborted_expect.push_back('{in_flight[i].number, int'(in_flight[i].tile_index), code, 0, bytes
                               });
    end
    in_flight.delete();
    while (flush) @(posedge clk);
    reg_read("HD_REG_STATE", value);
    if ((value & hd_c_const("HD_STATE_HALTED")) == 0) fail("not halted after the abort");
    reg_read("HD_REG_IRQ_STATUS", value);
    if ((value & hd_c_const("HD_IRQ_HALTED")) == 0) fail("HALTED cause not raised");
    drain_status();
    if (aborted_expect.size() != 0) fail("aborted tiles without status");
    // the tile slots restart in turn after the abort
    reg_write_ok("HD_REG_CTRL", hd_c_const("HD_CTRL_ABORT"));
    reg_read("HD_REG_STATE", value);
    if ((value & hd_c_const("HD_STATE_HALTED")) == 0) fail("ABORT while halted changed state");
    if (chance(50)) begin
      reg_write_ok("HD_REG_CTRL", hd_c_const("HD_CTRL_RESUME"));
    end else begin
      reg_write_ok("HD_REG_CTRL", hd_c_const("HD_CTRL_FLUSH"));
      unvalidated.delete();
      reg_read("HD_REG_STATE", value);
      if (state_queue(value) != 0) fail("queue not empty after FLUSH");
    end
  endtask

  task automatic test_reset();
    set_work_area();
    run_traffic(6, 0, 0);
    repeat (300 + $urandom % 2000) @(posedge clk);
    do_reset(3);
    // access in the first cycle after the reset
    check_reset_values();
    set_work_area();
    run_traffic(5, 1, 0);
    wait_idle(4000);
  endtask

  // STAT_POP writes back to back while refusals are written, so some pops
  // meet an entry arriving in an empty queue and must take it.
  int bypass_hits = 0;

  always @(posedge clk) begin
    if (u_dut.u_queue.status_bypass) bypass_hits <= bypass_hits + 1;
  end

  task automatic test_pop_race();
    int unsigned value;
    int unsigned unused;
    bit          err;
    set_work_area();
    for (int i = 0; i < 40 && bypass_hits < 3; i++) begin
      job_desc job;
      new_image();
      job = next_job(0);
      job.ncomp = 0;
      submit(job, err);
      if (err) fail("submit refused");
      repeat ($urandom % 3) @(posedge clk);
      do begin
        apb_access(1'b1, hd_c_const("HD_REG_STAT_POP"), 1, 4'hF, unused, err);
      end while (err);
      reg_read("HD_REG_STATE", value);
      if (state_status(value) != 0 || state_queue(value) != 0) fail("entry left after its pop");
    end
    if (bypass_hits == 0) fail("no pop met an arriving entry");
    $display("pops that took an arriving entry: %0d", bypass_hits);
  endtask

  // Two tiles with hd_quant held off the first offer. The second descriptor
  // must be loaded and validated while that offer is still open, and be
  // offered in the clock after the first offer closes.
  task automatic test_overlap();
    bit err;
    int waited;
    set_work_area();
    new_image();
    quant_hold = 1'b1;
    for (int i = 0; i < 2; i++) begin
      job_desc job;
      job = next_job(0);
      model_submit(job);
      submit(job, err);
      if (err) fail("submit refused");
    end
    waited = 0;
    @(negedge clk);
    while (!(u_dut.u_seq.offering && u_dut.u_seq.verdict_ready)) begin
      @(negedge clk);
      if (++waited > 40000) fail("second descriptor not validated while the first is offered");
    end
    $display("second verdict ready while the first offer is open, after %0d clocks", waited);
    quant_hold = 1'b0;
    while (u_dut.u_seq.offering) @(negedge clk);
    @(negedge clk);
    if (!u_dut.u_seq.offering) fail("second tile not offered in the clock after the first offer");
    wait_idle(400);
  endtask

  // STAT_INFO read whose setup clock meets an entry arriving in the empty
  // status queue. The read returns the queue as it was, and the next read
  // sees the entry.
  int read_race_hits = 0;
  bit read_race_seen;

  always @(posedge clk) begin
    if (apb.psel && !apb.penable && !apb.pwrite
        && (32'(apb.paddr) == hd_c_const("HD_REG_STAT_INFO")) && u_dut.status_push
        && !u_dut.status_valid) begin
      read_race_seen <= 1'b1;
    end
  end

  task automatic test_read_race();
    int unsigned value;
    bit          err;
    set_work_area();
    for (int i = 0; i < 60 && read_race_hits < 3; i++) begin
      job_desc job;
      new_image();
      job = next_job(0);
      job.ncomp = 0;
      submit(job, err);
      if (err) fail("submit refused");
      repeat ($urandom % 3) @(posedge clk);
      do begin
        read_race_seen = 1'b0;
        reg_read("HD_REG_STAT_INFO", value);
        if (read_race_seen) begin
          read_race_hits++;
          if ((value & hd_c_const("HD_STAT_INFO_VALID")) != 0)
            fail("a read saw an entry written in its setup clock");
          reg_read("HD_REG_STAT_INFO", value);
          if ((value & hd_c_const("HD_STAT_INFO_VALID")) == 0)
            fail("the read after a racing entry does not see it");
        end
      end while ((value & hd_c_const("HD_STAT_INFO_VALID")) == 0);
      reg_write_ok("HD_REG_STAT_POP", 1);
    end
    if (read_race_hits == 0) fail("no read met an arriving entry");
    $display("reads that met an arriving entry: %0d", read_race_hits);
  endtask

  // Directed job whose tag trees exceed the limit with blocks within it.
  // Four LL-only components of 5 x 200 blocks in precincts one block high
  // give 4,000 blocks and 8,800 nodes.
  task automatic test_nodes();
    job_desc job;
    bit      err;
    set_work_area();
    new_image();
    job = next_job(0);
    job.siz = '{20, 800, 0, 0, 20, 800, 0, 0};
    job.tiles_x = 1;
    job.tiles_y = 1;
    job.col = 0;
    job.row = 0;
    job.first_tile = 1;
    job.ncomp = 4;
    job.mct = 0;
    for (int c = 0; c < 4; c++) begin
      job.levels[c] = 0;
      job.xcb[c] = 2;
      job.ycb[c] = 2;
      job.irrev[c] = 0;
      job.precision[c] = 8;
      job.ppx[c][0] = 15;
      job.ppy[c][0] = 2;
    end
    if (job.check(model_header, WORK_BASE, SLOT_SIZE) != hd_c_const("HD_REF_NODES"))
      fail($sformatf(
           "model gives reason %0d for %0d blocks and %0d nodes", job.reason, job.blocks, job.nodes
           ));
    model_submit(job);
    submit(job, err);
    wait_idle(400);
  endtask

  // Directed job at exactly BLOCKS_MAX blocks whose tag trees exceed the
  // limit. Three components of 5 x 256 blocks and one of 2 x 128 blocks, all
  // in precincts one block high, give 4,096 blocks and 8,832 nodes.
  task automatic test_nodes_edge();
    job_desc job;
    bit      err;
    int      reason;
    set_work_area();
    new_image();
    job = next_job(0);
    job.siz = '{20, 1024, 0, 0, 20, 1024, 0, 0};
    job.tiles_x = 1;
    job.tiles_y = 1;
    job.col = 0;
    job.row = 0;
    job.first_tile = 1;
    job.ncomp = 4;
    job.mct = 0;
    for (int c = 0; c < 4; c++) begin
      job.levels[c] = 0;
      job.xcb[c] = (c == 3) ? 4 : 2;
      job.ycb[c] = (c == 3) ? 3 : 2;
      job.irrev[c] = 0;
      job.precision[c] = 8;
      job.ppx[c][0] = 15;
      job.ppy[c][0] = job.ycb[c];
    end
    reason = int'(job.check(model_header, WORK_BASE, SLOT_SIZE));
    if (reason != hd_c_const("HD_REF_NODES") || job.blocks != BLOCKS_MAX)
      fail($sformatf(
           "model gives reason %0d for %0d blocks and %0d nodes", job.reason, job.blocks, job.nodes
           ));
    model_submit(job);
    submit(job, err);
    wait_idle(400);
  endtask

  // ---------------------------------------------------------------------------
  // Refusal time of the field rules
  // ---------------------------------------------------------------------------

  // Clocks from the end of a SUBMIT to the status write of a descriptor that
  // breaks a rule up to PRECINCT, with the encoder otherwise idle. The load
  // takes 130 clocks and validation at most 100 more.
  localparam int unsigned EARLY_REFUSAL_CLOCKS = 230;
  localparam int unsigned LATE_REFUSAL_CLOCKS = 20_000;

  // One 64 x 64 tile of four components with five levels and 4 x 4 blocks,
  // so that a band walk over it takes far longer than the field rules.
  function automatic job_desc wide_walk_job();
    job_desc     job;
    int unsigned single[8];
    single = '{64, 64, 0, 0, 64, 64, 0, 0};
    job = new();
    job.make_valid(single, 1, 1, 4, 8, 0, 0);
    job.first_tile = 1;
    job.last_tile  = 1;
    job.mct        = 0;
    job.prog       = 0;
    job.tp_split   = 0;
    job.layers     = 2;
    job.budget     = '{default: 0};
    for (int c = 0; c < 4; c++) begin
      job.irrev[c]     = 0;
      job.levels[c]    = 5;
      job.xcb[c]       = 2;
      job.ycb[c]       = 2;
      job.guard[c]     = 2;
      job.roi_shift[c] = 0;
      for (int r = 0; r < 6; r++) begin
        job.ppx[c][r] = 15;
        job.ppy[c][r] = 15;
      end
    end
    job.number = job_count++;
    return job;
  endfunction

  function automatic job_desc broken_job(int rule);
    job_desc job;
    job = wide_walk_job();
    case (rule)
      0:  job.ncomp = 5;
      1:  job.ncomp = 6;
      2:  job.ncomp = 7;
      3:  job.ncomp = 0;
      4:  job.precision[2] = 0;
      5:  job.precision[3] = 17;
      6:  job.levels[1] = 6;
      7:  job.levels[3] = 7;
      8:  job.xcb[0] = 1;
      9:  job.ycb[2] = 7;
      10: job.guard[3] = 0;
      11: job.siz[2] = 64;
      12: job.tiles_y = 2;
      13: begin
        job.siz = '{1500, 64, 0, 0, 1500, 64, 0, 0};
      end
      14: begin
        job.ncomp = 2;
        job.mct   = 1;
      end
      15: job.ppx[1][3] = 0;
      16: job.ppy[3][5] = 0;
      17: job.prog = 5;
      18: begin
        job.prog     = 3;
        job.tp_split = 1;
      end
      19: job.layers = 0;
      20: job.layers = 17;
      21: begin
        job.ncomp     = 6;
        job.levels[0] = 7;
        job.ppx[0][1] = 0;
      end
      22: begin
        job.levels[2] = 7;
        job.xcb[1]    = 0;
      end
      23: begin
        job.xcb[3]    = 15;
        job.guard[0]  = 0;
        job.ppy[0][2] = 0;
      end
      24: begin
        job.ppx[2][4] = 0;
        job.siz       = '{64, 1100, 0, 0, 64, 1100, 0, 0};
      end
      25: begin
        job.ncomp     = 3;
        job.mct       = 1;
        job.irrev[1]  = 1;
        job.ppy[1][1] = 0;
      end
      26: begin
        job.layers = 0;
        job.prog   = 6;
      end
      default: begin
        job.layers    = 0;
        job.levels[0] = 0;
        job.ppx[0][0] = 0;
        job.ppy[0][0] = 0;
      end
    endcase
    return job;
  endfunction

  localparam int BROKEN_JOBS = 28;

  // Every field rule, and descriptors breaking several, must be refused with
  // the lowest broken rule and in bounded time. Rules up to PRECINCT must end
  // before the band walk. A legal descriptor then runs.
  task automatic test_refuse_bound();
    bit err;
    set_work_area();
    stages_hold = 0;
    for (int rule = 0; rule < BROKEN_JOBS; rule++) begin
      job_desc     job;
      int          reason;
      int unsigned limit;
      int unsigned clocks;
      job    = broken_job(rule);
      reason = job.check(model_header, WORK_BASE, SLOT_SIZE);
      if (reason == 0) fail($sformatf("broken descriptor %0d accepted by the model", rule));
      limit = (reason <= int'(hd_c_const("HD_REF_PRECINCT"))) ? EARLY_REFUSAL_CLOCKS :
          LATE_REFUSAL_CLOCKS;
      model_submit(job);
      submit(job, err);
      if (err) fail("submit refused");
      clocks = 0;
      @(negedge clk);
      while (!u_dut.status_push) begin
        @(negedge clk);
        if (++clocks > limit)
          fail($sformatf(
               "descriptor %0d (reason %0d) not refused within %0d clocks, STATE %08x",
               rule,
               reason,
               limit,
               {
                 u_dut.status_count, u_dut.queue_count, 6'd0, u_dut.halted, u_dut.busy
               }
               ));
      end
      $display("descriptor %0d refused with reason %0d after %0d clocks", rule, reason, clocks);
      wait_idle(100);
      if (refused_expect.size() != 0 || unvalidated.size() != 0) fail("refusal status missing");
    end
    begin
      job_desc job;
      job = wide_walk_job();
      if (job.check(model_header, WORK_BASE, SLOT_SIZE) != 0)
        fail("the legal descriptor is refused by the model");
      model_submit(job);
      submit(job, err);
      if (err) fail("submit refused");
      wait_idle(400);
      if (completed != 1) fail("the legal descriptor did not complete");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Interrupt clock
  // ---------------------------------------------------------------------------

  function automatic bit done_pending();
    return (32'(u_dut.u_regs.irq_status) & hd_c_const("HD_IRQ_DONE")) != 0;
  endfunction

  // Returns one time step after the clock edge that writes a status entry
  task automatic wait_status_write();
    int clocks;
    clocks = 0;
    @(negedge clk);
    while (!u_dut.status_push) begin
      @(negedge clk);
      if (++clocks > LATE_REFUSAL_CLOCKS) fail("no status entry written");
    end
    @(posedge clk);
    #1;
  endtask

  task automatic refuse_one();
    job_desc job;
    bit      err;
    new_image();
    job = next_job(0);
    job.ncomp = 0;
    model_submit(job);
    submit(job, err);
    if (err) fail("submit refused");
  endtask

  // irq follows the registered causes one clock later: after the status
  // write, after an IRQ_STATUS clear and after IRQ_ENABLE writes. Every
  // register write returns one time step after its access edge.
  task automatic test_irq();
    set_work_area();
    reg_write_ok("HD_REG_IRQ_ENABLE", hd_c_const("HD_IRQ_DONE"));

    // cause set by a status write
    refuse_one();
    wait_status_write();
    if (!done_pending()) fail("DONE not set by the status write");
    if (irq) fail("irq high in the clock in which DONE is set");
    @(posedge clk);
    #1;
    if (!irq) fail("irq low one clock after DONE was set");

    // cleared by IRQ_STATUS
    reg_write_ok("HD_REG_IRQ_STATUS", hd_c_const("HD_IRQ_ALL"));
    if (done_pending()) fail("DONE not cleared by the IRQ_STATUS write");
    if (!irq) fail("irq low in the clock after the access edge of the IRQ_STATUS write");
    @(posedge clk);
    #1;
    if (irq) fail("irq high one clock after DONE was cleared");
    drain_status();

    // disabled and enabled again by IRQ_ENABLE
    refuse_one();
    wait_status_write();
    @(posedge clk);
    #1;
    if (!irq) fail("irq low one clock after the second DONE was set");
    reg_write_ok("HD_REG_IRQ_ENABLE", 0);
    if (!irq) fail("irq low in the clock after the access edge of the IRQ_ENABLE clear");
    @(posedge clk);
    #1;
    if (irq) fail("irq high one clock after DONE was disabled");
    reg_write_ok("HD_REG_IRQ_ENABLE", hd_c_const("HD_IRQ_DONE"));
    if (irq) fail("irq high in the clock after the access edge of the IRQ_ENABLE set");
    @(posedge clk);
    #1;
    if (!irq) fail("irq low one clock after DONE was enabled again");
    drain_status();

    // low from the start of a reset
    fork
      do_reset(3);
      begin
        @(negedge rst_n);
        #1;
        if (irq) fail("irq high while rst_n is low");
      end
    join
    @(posedge clk);
    #1;
    if (irq) fail("irq high after reset");
  endtask

  // ---------------------------------------------------------------------------
  // Tiles far out on the reference grid
  // ---------------------------------------------------------------------------

  function automatic job_desc far_job(int unsigned image[8], int unsigned col, int unsigned row,
                                      int unsigned levels, int unsigned precinct,
                                      int unsigned block, int unsigned progression);
    job_desc job;
    job = new();
    job.make_valid(image, 1, 1, 1, 8, 0, 0);
    job.tiles_x      = int'((longint'(image[0]) - image[6] + image[4] - 1) / image[4]);
    job.tiles_y      = int'((longint'(image[1]) - image[7] + image[5] - 1) / image[5]);
    job.col          = col;
    job.row          = row;
    job.first_tile   = 1;
    job.last_tile    = 1;
    job.prog         = progression;
    job.tp_split     = 0;
    job.layers       = 1;
    job.budget       = '{default: 0};
    job.irrev[0]     = 0;
    job.levels[0]    = levels;
    job.xcb[0]       = block;
    job.ycb[0]       = block;
    job.guard[0]     = 2;
    job.roi_shift[0] = 0;
    for (int r = 0; r < 6; r++) begin
      job.ppx[0][r] = precinct;
      job.ppy[0][r] = precinct;
    end
    job.number = job_count++;
    return job;
  endfunction

  task automatic test_far();
    job_desc     jobs [$];
    int unsigned image[8];
    bit          err;
    set_work_area();

    // precinct 0x4000 in x and in y, no levels
    image = '{32'h4000B, 4, 32'h40007, 0, 16, 4, 32'h40003, 0};
    jobs.push_back(far_job(image, 0, 0, 0, 4, 2, 0));
    image = '{4, 32'h4000B, 0, 32'h40007, 4, 16, 0, 32'h40003};
    jobs.push_back(far_job(image, 0, 0, 0, 4, 2, 0));

    // the last code block of the grid, also under RPCL
    image = '{'1, 4, 32'hFFFF_FFFB, 0, 8, 4, 32'hFFFF_FFF7, 0};
    jobs.push_back(far_job(image, 0, 0, 1, 2, 2, 0));
    jobs.push_back(far_job(image, 0, 0, 0, 2, 2, 2));
    image = '{4, '1, 0, 32'hFFFF_FFFB, 4, 8, 0, 32'hFFFF_FFF7};
    jobs.push_back(far_job(image, 0, 0, 0, 2, 2, 0));

    // tile column or row 15 of 16, ending at the top of the grid
    image = '{'1, 8, 32'hFFFF_FE05, 0, 32'h20, 8, 32'hFFFF_FE00, 0};
    jobs.push_back(far_job(image, 15, 0, 0, 15, 3, 0));
    image = '{8, '1, 0, 32'hFFFF_FE05, 8, 32'h20, 0, 32'hFFFF_FE00};
    jobs.push_back(far_job(image, 0, 15, 3, 15, 3, 4));

    // tiles of 2^31 whose start plus size passes 2^32
    image = '{
        '1,
        '1,
        32'hFFFF_FC00,
        32'hFFFF_FD00,
        32'h8000_0000,
        32'h8000_0000,
        32'h7FFF_FE00,
        32'h7FFF_FF00
    };
    jobs.push_back(far_job(image, 0, 0, 5, 6, 4, 0));
    jobs.push_back(far_job(image, 1, 1, 5, 9, 5, 1));

    // one tile of the largest size, and a tile above 2^31 at every level
    image = '{
        '1,
        32'h8000_0100,
        32'hFFFF_FC81,
        32'h8000_0000,
        '1,
        '1,
        32'hFFFF_FC00,
        32'h7FFF_FF00
    };
    jobs.push_back(far_job(image, 0, 0, 5, 15, 4, 1));
    image = '{
        32'h8000_0400,
        32'hC000_0305,
        32'h8000_0000,
        32'hC000_0003,
        32'h400,
        32'h100,
        32'h8000_0000,
        32'hC000_0000
    };
    jobs.push_back(far_job(image, 0, 2, 5, 6, 4, 3));

    foreach (jobs[i]) begin
      int reason;
      reason = jobs[i].check(model_header, WORK_BASE, SLOT_SIZE);
      if (reason != 0)
        fail($sformatf("far descriptor %0d refused by the model with %0d", i, reason));
      $display("far descriptor %0d: tile %0d %0d %0d %0d, %0d blocks, %0d nodes", i, jobs[i].tx0,
               jobs[i].ty0, jobs[i].tx1, jobs[i].ty1, jobs[i].blocks, jobs[i].nodes);
      model_submit(jobs[i]);
      submit(jobs[i], err);
      if (err) fail("submit refused");
      wait_idle(400);
    end
    if (completed != jobs.size()) fail("far descriptors did not all complete");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "regs";
    if (!$value$plusargs("abort=%d", abort_mode)) abort_mode = 0;
    if (!$value$plusargs("jobs=%d", jobs_wanted)) jobs_wanted = 24;
    if (!$value$plusargs("refuse_pct=%d", refuse_pct)) refuse_pct = 20;
    if (!$value$plusargs("pop_pct=%d", pop_pct)) pop_pct = 100;
    far_grid = $test$plusargs("far");
    void'($urandom(seed));
    axi_err_valid = '0;
    axi_err_id    = '0;
    stages_hold   = 0;
    apb.psel      = 1'b0;
    apb.penable   = 1'b0;
    apb.pwrite    = 1'b0;
    apb.paddr     = '0;
    apb.pwdata    = '0;
    apb.pstrb     = '0;
    apb.pprot     = '0;
    new_image();
    do_reset(5);

    case (test)
      "regs":   test_regs();
      "read_race": test_read_race();
      "overlap": test_overlap();
      "full":   test_full();
      "refuse": test_refuse();
      "flow": begin
        set_work_area();
        run_traffic(jobs_wanted, 1, 0);
        wait_idle(20000);
      end
      "abort": begin
        set_work_area();
        run_traffic(jobs_wanted, 1, jobs_wanted / 2);
        wait_idle(20000);
      end
      "reset":  test_reset();
      "nodes":  test_nodes();
      "nodes_edge": test_nodes_edge();
      "pop":    test_pop_race();
      "refuse_bound": test_refuse_bound();
      "irq":    test_irq();
      "far":    test_far();
      default:  fail({"unknown test ", test});
    endcase

    drain_status();
    if (refused_expect.size() != 0 || ok_done.size() != 0 || unvalidated.size() != 0)
      fail($sformatf(
           "outcomes left: refused %0d, ok %0d, unvalidated %0d",
           refused_expect.size(),
           ok_done.size(),
           unvalidated.size()
           ));
    $display("submitted %0d, started %0d, completed %0d, statuses %0d, packet waits %0d",
             submitted, started, completed, statuses_seen, packet_waits);
    if (test == "abort" && aborts_done == 0) fail("no abort took place");
    foreach (reason_hits[r]) $display("refusal reason %0d seen %0d times", r, reason_hits[r]);
    $display("TEST PASSED");
    $finish;
  end

endmodule
