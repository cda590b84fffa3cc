// =============================================================================
// hd_rate_cache.sv
// Pass cache of the rate stage, four banks
// =============================================================================

module hd_rate_cache
  import hd_pkg::*;
  import hd_rate_pkg::*;
#(
    parameter  int unsigned ENTRIES = 8192,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input  logic                     clk,
    input  logic [        1:0]       wr_en,
    input  logic [INDEX_W-1:0]       wr_index,
    input  logic [        1:0][63:0] wr_data,
    input  logic                     rd_en,
    input  logic [INDEX_W-1:0]       rd_index,
    output logic [        3:0][63:0] rd_data
);

  localparam int unsigned BANKS = 4;
  localparam int unsigned DEPTH = ENTRIES / BANKS;
  localparam int unsigned ROW_W = INDEX_W - 2;

  // ---------------------------------------------------------------------------
  // Stored entries
  // ---------------------------------------------------------------------------

  // An entry is kept in 32 bits. A pass is a hull point exactly when its
  // slope is not 0, and a cumulative length never passes the block's
  // code-byte area, at most 31,168 bytes, so the hull bit and the upper
  // length bits are not stored.
  localparam int unsigned STORED_LEN_W = 15;

  typedef struct packed {
    logic [SLOPE_W-1:0]      slope;
    logic                    term;
    logic [STORED_LEN_W-1:0] length;
  } stored_entry_t;

  localparam int unsigned STORED_W = $bits(stored_entry_t);

  // the bound checker asserts that no stored bit is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic stored_entry_t narrow_entry(input hd_rate_entry_t entry);
    stored_entry_t stored;
    stored.slope  = entry.slope;
    stored.term   = entry.term;
    stored.length = STORED_LEN_W'(entry.length);
    return stored;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic hd_rate_entry_t widen_entry(input stored_entry_t stored);
    hd_rate_entry_t entry;
    entry        = '0;
    entry.slope  = stored.slope;
    entry.hull   = stored.slope != '0;
    entry.term   = stored.term;
    entry.length = 24'(stored.length);
    return entry;
  endfunction

  // ---------------------------------------------------------------------------
  // Bank addresses
  // ---------------------------------------------------------------------------

  // Consecutive entries sit in consecutive banks, so two written or four read
  // entries never meet in one bank.
  logic [INDEX_W-1:0]               wr_next;
  logic [  BANKS-1:0]               bank_en;
  logic [  BANKS-1:0]               bank_we;
  logic [  BANKS-1:0][   ROW_W-1:0] bank_addr;
  logic [  BANKS-1:0][STORED_W-1:0] bank_wdata;
  logic [  BANKS-1:0][STORED_W-1:0] bank_rdata;
  logic [        1:0]               rd_rotate;

  assign wr_next = wr_index + 1'b1;

  always_comb begin
    for (int b = 0; b < int'(BANKS); b++) begin
      bank_en[b]    = rd_en;
      bank_we[b]    = 1'b0;
      bank_addr[b]  = rd_index[INDEX_W-1:2] + ROW_W'(b < int'(rd_index[1:0]));
      bank_wdata[b] = narrow_entry(wr_data[0]);
      if (wr_en[0] && int'(wr_index[1:0]) == b) begin
        bank_en[b]   = 1'b1;
        bank_we[b]   = 1'b1;
        bank_addr[b] = wr_index[INDEX_W-1:2];
      end
      if (wr_en[1] && int'(wr_next[1:0]) == b) begin
        bank_en[b]    = 1'b1;
        bank_we[b]    = 1'b1;
        bank_addr[b]  = wr_next[INDEX_W-1:2];
        bank_wdata[b] = narrow_entry(wr_data[1]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    hd_ram_1p #(
        .WIDTH (STORED_W),
        .DEPTH (DEPTH),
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
  // Read order
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_rotate <= rd_index[1:0];
    end
  end

  always_comb begin
    for (int j = 0; j < int'(BANKS); j++) begin
      rd_data[j] = widen_entry(bank_rdata[2'(rd_rotate+2'(j))]);
    end
  end

endmodule
