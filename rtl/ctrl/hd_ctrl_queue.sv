// =============================================================================
// hd_ctrl_queue.sv
// Descriptor queue, status queue and descriptor loader
// =============================================================================

module hd_ctrl_queue
  import hd_pkg::*;
  import hd_ctrl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // submit copy
    input  logic               copy_start,
    input  logic               copy_write,
    input  logic [ WORD_W-1:0] copy_word,
    input  logic [       31:0] copy_data,
    input  logic               copy_done,
    output logic               queue_full,
    output logic [COUNT_W-1:0] queue_count,
    output logic               ev_space,

    // release and discard
    input logic                   desc_free,
    input logic [DESC_SLOT_W-1:0] desc_free_index,
    input logic                   discard,

    // front load, in submission order
    input  logic                      front_enable,
    input  logic                      front_release,
    input  logic                      order_pop,
    output logic                      front_valid,
    output logic    [DESC_SLOT_W-1:0] front_desc,
    output hd_job_t                   front_job,

    // back load, for a descriptor already in flight
    input  logic                      back_request,
    input  logic    [DESC_SLOT_W-1:0] back_request_desc,
    input  logic                      back_release,
    output logic                      back_valid,
    output hd_job_t                   back_job,

    input logic cancel,

    // status queue
    input  logic                     status_push,
    input  hd_status_t               status_entry,
    output logic                     status_room,
    input  logic                     status_pop,
    output logic                     status_valid,
    output hd_status_t               status_head,
    output logic       [COUNT_W-1:0] status_count
);

  localparam int unsigned RAM_DEPTH = QUEUE_DEPTH * DESC_WORDS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);

  // ---------------------------------------------------------------------------
  // Descriptor slots
  // ---------------------------------------------------------------------------

  logic [QUEUE_DEPTH-1:0] allocated;
  logic [QUEUE_DEPTH-1:0] freed;
  logic [QUEUE_DEPTH-1:0] available;
  logic [DESC_SLOT_W-1:0] new_index;
  logic [DESC_SLOT_W-1:0] copy_index_q;
  // The order FIFO holds at most the allocated slots, so it is never full
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   order_room;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    freed = '0;
    if (desc_free) begin
      freed[desc_free_index] = 1'b1;
    end
  end

  // A slot freed in this clock is available to a submit in the same clock.
  assign available  = ~(allocated & ~freed);
  assign queue_full = (available == '0);

  always_comb begin
    new_index = '0;
    for (int i = QUEUE_DEPTH - 1; i >= 0; i--) begin
      if (available[i]) begin
        new_index = DESC_SLOT_W'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocated    <= '0;
      copy_index_q <= '0;
    end else if (discard) begin
      allocated <= '0;
    end else begin
      allocated <= allocated & ~freed;
      if (copy_start) begin
        allocated[new_index] <= 1'b1;
        copy_index_q         <= new_index;
      end
    end
  end

  always_comb begin
    queue_count = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      queue_count = queue_count + COUNT_W'(allocated[i]);
    end
  end

  // A submit in the clock of a release keeps the queue full
  assign ev_space = (allocated == '1) && (((freed != '0) && !copy_start) || discard);

  // ---------------------------------------------------------------------------
  // Submission order
  // ---------------------------------------------------------------------------

  logic                               order_valid;
  logic [            DESC_SLOT_W-1:0] order_head;
  // Read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(QUEUE_DEPTH + 1)-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hd_fifo #(
      .WIDTH(DESC_SLOT_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (discard),
      .in_valid (copy_done),
      .in_ready (order_room),
      .in_data  (copy_index_q),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_head),
      .count    (order_count)
  );

  // ---------------------------------------------------------------------------
  // Descriptor RAM
  // ---------------------------------------------------------------------------

  logic                  ram_read;
  logic [RAM_ADDR_W-1:0] ram_read_addr;
  logic [          31:0] ram_read_data;

  hd_ram_2p #(
      .WIDTH(32),
      .DEPTH(RAM_DEPTH)
  ) u_desc_ram (
      .clk    (clk),
      .rd_en  (ram_read),
      .rd_addr(ram_read_addr),
      .rd_data(ram_read_data),
      .wr_en  (copy_write),
      .wr_addr({copy_index_q, copy_word}),
      .wr_data(copy_data),
      .wr_mask('1)
  );

  // ---------------------------------------------------------------------------
  // Loader
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    LOAD_IDLE,
    LOAD_FRONT,
    LOAD_BACK
  } load_state_e;

  load_state_e                   load_state;
  logic        [     WORD_W-1:0] read_word;
  logic                          read_last;
  logic                          data_valid;
  logic        [     WORD_W-1:0] data_word;
  logic                          data_last;
  logic        [DESC_SLOT_W-1:0] load_desc;
  logic                          start_back;
  logic                          start_front;

  // The last word lands one clock after the loader goes idle, so a new load
  // waits for it to avoid a second load of the same descriptor.
  assign start_back = (load_state == LOAD_IDLE) && !data_valid && back_request && !back_valid;
  assign start_front = (load_state == LOAD_IDLE) && !data_valid && !start_back && front_enable
      && order_valid && !front_valid;
  assign read_last = (read_word == WORD_W'(DESC_WORDS - 1));
  assign ram_read = (load_state != LOAD_IDLE);
  assign ram_read_addr = {load_desc, read_word};

  always_ff @(posedge clk) begin
    if (!rst_n || cancel) begin
      load_state <= LOAD_IDLE;
      read_word  <= '0;
      data_valid <= 1'b0;
      data_last  <= 1'b0;
    end else begin
      data_valid <= ram_read;
      data_last  <= ram_read && read_last;
      if (start_back) begin
        load_state <= LOAD_BACK;
        read_word  <= '0;
      end else if (start_front) begin
        load_state <= LOAD_FRONT;
        read_word  <= '0;
      end else if (ram_read) begin
        read_word <= read_word + WORD_W'(1);
        if (read_last) begin
          load_state <= LOAD_IDLE;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_back) begin
      load_desc <= back_request_desc;
    end else if (start_front) begin
      load_desc <= order_head;
    end
    data_word <= read_word;
  end

  // Target of the word in flight
  logic target_back;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      target_back <= 1'b0;
    end else if (ram_read) begin
      target_back <= (load_state == LOAD_BACK);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cancel) begin
      front_valid <= 1'b0;
      back_valid  <= 1'b0;
    end else begin
      if (front_release) begin
        front_valid <= 1'b0;
      end else if (data_last && !target_back) begin
        front_valid <= 1'b1;
      end
      if (back_release) begin
        back_valid <= 1'b0;
      end else if (data_last && target_back) begin
        back_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_front) begin
      front_desc <= order_head;
    end
    if (data_valid && !target_back) begin
      front_job <= apply_word(front_job, data_word, ram_read_data);
    end
    if (data_valid && target_back) begin
      back_job <= apply_word(back_job, data_word, ram_read_data);
    end
  end

  // ---------------------------------------------------------------------------
  // Status queue
  // ---------------------------------------------------------------------------

  logic [$clog2(QUEUE_DEPTH + 1)-1:0] status_fill;
  logic                               status_bypass;

  // A pop that meets the first entry of an empty queue takes that entry.
  assign status_bypass = status_pop && !status_valid && status_push;

  hd_fifo #(
      .WIDTH($bits(hd_status_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_status (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (status_push && !status_bypass),
      .in_ready (status_room),
      .in_data  (status_entry),
      .out_valid(status_valid),
      .out_ready(status_pop && status_valid),
      .out_data (status_head),
      .count    (status_fill)
  );

  assign status_count = COUNT_W'(status_fill);

endmodule
