// Refetch entry: a clean line whose hit data was uncorrectable is dropped and read again.
module bt_bank_refetch
  import bt_pkg::*;
  import bt_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // P5 reply of a hit, with its SRAM check
    input  logic                             p5_reply,            // data reply of a clean hit
    input  data_source_e                     p5_source,
    input  logic         [       CORE_W-1:0] p5_core,
    input  logic         [EGRESS_SLOT_W-1:0] p5_slot,
    input  logic         [  LINE_ADDR_W-1:0] p5_line,
    input  logic                             sram_uncorrectable,
    output logic         [    NUM_CORES-1:0] sram_hold,

    // MRAM data for an egress slot
    input  logic                     mram_valid,
    input  logic [       CORE_W-1:0] mram_core,
    input  logic [EGRESS_SLOT_W-1:0] mram_slot,
    input  logic                     mram_uncorrectable,
    output logic                     mram_hold,

    // drop pass
    output logic                   drop_valid,
    output logic [LINE_ADDR_W-1:0] line,
    input  logic                   drop_take,

    // memory read
    output logic                  read_valid,
    input  logic                  read_issued,
    input  logic                  fill_valid,
    input  logic [RD_ENTRY_W-1:0] fill_entry,
    input  logic [    LINE_W-1:0] fill_data,
    input  logic                  fill_error,

    // good data for the held reply
    output logic                     late_valid,
    output logic [    NUM_CORES-1:0] late_core_select,
    output logic [EGRESS_SLOT_W-1:0] late_slot,
    output logic [       LINE_W-1:0] late_data,
    output logic                     late_poison,
    output logic                     busy               // a refetch is not finished
);

  // MRAM REPLIES IN FLIGHT
  // A reply waiting for MRAM data remembers its line and whether that line was clean.
  logic [NUM_CORES-1:0][EGRESS_DEPTH-1:0] slot_clean;
  logic [NUM_CORES-1:0][EGRESS_DEPTH-1:0][LINE_ADDR_W-1:0] slot_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_clean <= '0;
    end else if (p5_source == DATA_MRAM) begin
      slot_clean[p5_core][p5_slot] <= p5_reply;
    end
  end

  always_ff @(posedge clk) begin
    if (p5_source == DATA_MRAM) slot_line[p5_core][p5_slot] <= p5_line;
  end

  // WAITING REPLIES
  // A reply that finds the entry busy, or replies already waiting, joins the queue and is held
  // until its own refetch, so it never returns poison for a clean line. Each waiting reply holds
  // an egress slot, so the queue has one place per slot and never overflows.
  localparam int QUEUE_DEPTH = NUM_CORES * EGRESS_DEPTH;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);

  typedef struct packed {
    logic [CORE_W-1:0]        core;
    logic [EGRESS_SLOT_W-1:0] slot;
    logic [LINE_ADDR_W-1:0]   line;
  } waiter_t;

  logic sram_error;
  logic mram_error;
  waiter_t sram_waiter;
  waiter_t mram_waiter;
  waiter_t [QUEUE_DEPTH-1:0] queue;
  logic [QUEUE_W-1:0] queue_head;
  logic [QUEUE_W-1:0] queue_tail;
  logic [QUEUE_W:0] queue_count;
  logic entry_busy;
  logic queue_start;
  logic sram_start;
  logic mram_start;
  logic sram_push;
  logic mram_push;

  assign sram_error  = p5_reply && p5_source == DATA_SRAM && sram_uncorrectable;
  assign mram_error  = mram_valid && mram_uncorrectable && slot_clean[mram_core][mram_slot];
  assign sram_waiter = '{core: p5_core, slot: p5_slot, line: p5_line};
  assign mram_waiter = '{core: mram_core, slot: mram_slot, line: slot_line[mram_core][mram_slot]};

  // The queue goes first, then an SRAM reply, then an MRAM reply.
  assign queue_start = !entry_busy && queue_count != '0;
  assign sram_start  = !entry_busy && queue_count == '0 && sram_error;
  assign mram_start  = !entry_busy && queue_count == '0 && !sram_error && mram_error;
  assign sram_push   = sram_error && !sram_start;
  assign mram_push   = mram_error && !mram_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
    end else begin
      queue_head <= queue_head + QUEUE_W'(queue_start);
      queue_tail <= queue_tail + QUEUE_W'(sram_push) + QUEUE_W'(mram_push);
      queue_count <= queue_count + (QUEUE_W + 1)'(sram_push) + (QUEUE_W + 1)'(mram_push)
          - (QUEUE_W + 1)'(queue_start);
    end
  end

  always_ff @(posedge clk) begin
    if (sram_push) queue[queue_tail] <= sram_waiter;
    if (mram_push) queue[queue_tail+QUEUE_W'(sram_push)] <= mram_waiter;
  end

  // ENTRY
  logic waiting;
  logic need_drop;
  logic need_read;
  logic [CORE_W-1:0] core;
  logic [EGRESS_SLOT_W-1:0] slot;
  logic done;

  assign entry_busy = waiting || need_drop;
  assign busy = entry_busy || queue_count != '0;
  assign done = waiting && fill_valid && fill_entry == RD_ENTRY_W'(REFETCH_ENTRY);

  always_comb begin
    sram_hold = '0;
    if (sram_error) sram_hold[p5_core] = 1'b1;
  end

  assign mram_hold = mram_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting   <= 1'b0;
      need_drop <= 1'b0;
      need_read <= 1'b0;
    end else begin
      if (queue_start || sram_start || mram_start) begin
        waiting   <= 1'b1;
        need_drop <= 1'b1;
        need_read <= 1'b1;
      end
      if (drop_take) need_drop <= 1'b0;
      if (read_issued) need_read <= 1'b0;
      if (done) waiting <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_start) begin
      core <= queue[queue_head].core;
      slot <= queue[queue_head].slot;
      line <= queue[queue_head].line;
    end else if (sram_start) begin
      core <= p5_core;
      slot <= p5_slot;
      line <= p5_line;
    end else if (mram_start) begin
      core <= mram_core;
      slot <= mram_slot;
      line <= slot_line[mram_core][mram_slot];
    end
  end

  assign drop_valid = need_drop;
  assign read_valid = need_read;

  // FILL
  assign late_valid = done;
  assign late_core_select = NUM_CORES'(1) << core;
  assign late_slot = slot;
  assign late_data = fill_data;
  assign late_poison = fill_error;

endmodule
