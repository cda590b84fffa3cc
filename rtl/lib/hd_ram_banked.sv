// =============================================================================
// hd_ram_banked.sv
// Two one-port banks by address parity, one read and one write
// =============================================================================

module hd_ram_banked #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 1024,
    // writes held a bank while that bank is read, at least two
    parameter  int unsigned QUEUE  = 2,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    // a queue has one entry left, so the next clock must not read
    output logic              crowded
);

  localparam int unsigned BANK_DEPTH = (DEPTH + 1) / 2;
  localparam int unsigned BANK_W = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------

  logic [1:0]             bank_en;
  logic [1:0]             bank_we;
  logic [1:0][BANK_W-1:0] bank_addr;
  logic [1:0][ WIDTH-1:0] bank_wdata;
  logic [1:0][ WIDTH-1:0] bank_rdata;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    hd_ram_1p #(
        .WIDTH (WIDTH),
        .DEPTH (BANK_DEPTH),
        .MASKED(1'b0)
    ) u_bank (
        .clk  (clk),
        .en   (bank_en[b]),
        .we   (bank_we[b]),
        .addr (bank_addr[b]),
        .wdata(bank_wdata[b]),
        .wmask('1),
        .rdata(bank_rdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Write queues
  // ---------------------------------------------------------------------------

  // A read takes its bank. A write whose bank is read, or whose bank still
  // holds older writes, waits in that bank's queue, oldest entry first.
  logic [1:0][QUEUE-1:0]             queue_valid;
  logic [1:0][QUEUE-1:0][BANK_W-1:0] queue_addr;
  logic [1:0][QUEUE-1:0][ WIDTH-1:0] queue_data;

  logic [1:0]                        read_bank;
  logic [1:0]                        write_bank;
  logic [1:0]                        drain;
  logic [1:0]                        direct;
  logic [1:0]                        enqueue;
  // checked by the bound checker: a write found its bank's queue full
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              overflow;
  logic                              deferred;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      read_bank[b]  = rd_en && (rd_addr[0] == 1'(b));
      write_bank[b] = wr_en && (wr_addr[0] == 1'(b));
      drain[b]      = !read_bank[b] && queue_valid[b][0];
      direct[b]     = !read_bank[b] && !queue_valid[b][0] && write_bank[b];
      enqueue[b]    = write_bank[b] && !direct[b];

      bank_en[b]    = read_bank[b] || drain[b] || direct[b];
      bank_we[b]    = !read_bank[b];
      bank_addr[b]  = read_bank[b] ? BANK_W'(rd_addr >> 1) :
                      drain[b] ? queue_addr[b][0] : BANK_W'(wr_addr >> 1);
      bank_wdata[b] = drain[b] ? queue_data[b][0] : wr_data;
    end
  end

  assign crowded = queue_valid[0][QUEUE-2] || queue_valid[1][QUEUE-2];

  // a write to a full queue that does not drain in this clock is lost
  always_comb begin
    overflow = 1'b0;
    deferred = 1'b0;
    for (int b = 0; b < 2; b++) begin
      if (enqueue[b] && queue_valid[b][QUEUE-1] && !drain[b]) overflow = 1'b1;
      if (enqueue[b]) deferred = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_valid <= '0;
      queue_addr  <= '0;
      queue_data  <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        begin : step
          logic [QUEUE-1:0]             valid;
          logic [QUEUE-1:0][BANK_W-1:0] addr;
          logic [QUEUE-1:0][ WIDTH-1:0] data;
          valid = queue_valid[b];
          addr  = queue_addr[b];
          data  = queue_data[b];
          if (drain[b]) begin
            for (int i = 0; i + 1 < int'(QUEUE); i++) begin
              valid[i] = valid[i+1];
              addr[i]  = addr[i+1];
              data[i]  = data[i+1];
            end
            valid[QUEUE-1] = 1'b0;
          end
          if (enqueue[b]) begin
            for (int i = int'(QUEUE) - 1; i >= 0; i--) begin
              if (!valid[i] && (i == 0 || valid[i-1])) begin
                valid[i] = 1'b1;
                addr[i]  = BANK_W'(wr_addr >> 1);
                data[i]  = wr_data;
              end
            end
          end
          queue_valid[b] <= valid;
          queue_addr[b]  <= addr;
          queue_data[b]  <= data;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  // A read of a word that still waits in the queue takes the newest such
  // write. A write in the clock of the read is not seen, as with the
  // two-port macros.
  logic             forward_hit;
  logic [WIDTH-1:0] forward_word;
  logic             held_bank;
  logic             held_forward;
  logic [WIDTH-1:0] held_word;

  always_comb begin
    forward_hit  = 1'b0;
    forward_word = '0;
    for (int i = 0; i < int'(QUEUE); i++) begin
      if (queue_valid[rd_addr[0]][i] && queue_addr[rd_addr[0]][i] == BANK_W'(rd_addr >> 1)) begin
        forward_hit  = 1'b1;
        forward_word = queue_data[rd_addr[0]][i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_bank    <= 1'b0;
      held_forward <= 1'b0;
      held_word    <= '0;
    end else if (rd_en) begin
      held_bank    <= rd_addr[0];
      held_forward <= forward_hit;
      held_word    <= forward_word;
    end
  end

  assign rd_data = held_forward ? held_word : bank_rdata[held_bank];

endmodule
