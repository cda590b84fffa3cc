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

  // Two consecutive entries share a word, so the banks fill the PDK's 64-bit
  // macros, and consecutive words sit in consecutive banks. The four entries
  // of a read span at most three words, and the two of a write at most two,
  // so they never meet in one bank.
  localparam int unsigned WORDS = ENTRIES / 2;
  localparam int unsigned WORD_W = INDEX_W - 1;
  localparam int unsigned ROWS = WORDS / BANKS;
  localparam int unsigned ROW_W = WORD_W - 2;

  logic [INDEX_W-1:0]                          wr_next;
  logic [ WORD_W-1:0]                          rd_word;
  logic [  BANKS-1:0]                          bank_en;
  logic [  BANKS-1:0]                          bank_we;
  logic [  BANKS-1:0][ROW_W-1:0]               bank_addr;
  logic [  BANKS-1:0][      1:0][STORED_W-1:0] bank_wdata;
  logic [  BANKS-1:0][      1:0][STORED_W-1:0] bank_wmask;
  logic [  BANKS-1:0][      1:0][STORED_W-1:0] bank_rdata;
  logic [        2:0]                          rd_rotate;

  assign wr_next = wr_index + 1'b1;
  assign rd_word = rd_index[INDEX_W-1:1];

  always_comb begin
    for (int b = 0; b < int'(BANKS); b++) begin
      bank_en[b]    = rd_en;
      bank_we[b]    = 1'b0;
      bank_addr[b]  = rd_word[WORD_W-1:2] + ROW_W'(b < int'(rd_word[1:0]));
      bank_wdata[b] = '0;
      bank_wmask[b] = '0;
      if (wr_en[0] && int'(wr_index[2:1]) == b) begin
        bank_en[b]                 = 1'b1;
        bank_we[b]                 = 1'b1;
        bank_addr[b]               = wr_index[INDEX_W-1:3];
        bank_wdata[b][wr_index[0]] = narrow_entry(wr_data[0]);
        bank_wmask[b][wr_index[0]] = '1;
      end
      if (wr_en[1] && int'(wr_next[2:1]) == b) begin
        bank_en[b]                = 1'b1;
        bank_we[b]                = 1'b1;
        bank_addr[b]              = wr_next[INDEX_W-1:3];
        bank_wdata[b][wr_next[0]] = narrow_entry(wr_data[1]);
        bank_wmask[b][wr_next[0]] = '1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    hd_ram_1p #(
        .WIDTH(2 * STORED_W),
        .DEPTH(ROWS)
    ) u_bank (
        .clk  (clk),
        .en   (bank_en[b]),
        .we   (bank_we[b]),
        .addr (bank_addr[b]),
        .wdata(bank_wdata[b]),
        .wmask(bank_wmask[b]),
        .rdata(bank_rdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Read order
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_rotate <= rd_index[2:0];
    end
  end

  // Entry j of the read lies in word (rotate + j) / 2, half (rotate + j) % 2
  always_comb begin
    for (int j = 0; j < int'(BANKS); j++) begin
      logic [2:0] at;
      at         = rd_rotate + 3'(j);
      rd_data[j] = widen_entry(bank_rdata[at[2:1]][at[0]]);
    end
  end

endmodule
