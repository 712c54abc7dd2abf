// Ordered response and snoop streams, one per core, with late data fill.
module bt_bank_egress
  import bt_pkg::*;
  import bt_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // P4 allocations, first the response then a snoop, and the P5 SRAM line
    input egress_alloc_t [NUM_CORES-1:0] alloc_first,
    input egress_alloc_t [NUM_CORES-1:0] alloc_second,
    input logic          [   LINE_W-1:0] sram_data,
    input logic                          sram_poison,
    input logic          [NUM_CORES-1:0] sram_hold,     // the P5 reply waits for a refetch

    // MRAM read data
    input logic                     mram_valid,
    input logic [    NUM_CORES-1:0] mram_core_select,
    input logic [EGRESS_SLOT_W-1:0] mram_slot,
    input logic [       LINE_W-1:0] mram_data,
    input logic                     mram_poison,
    input logic                     mram_hold,

    // refetched data
    input logic                     late_valid,
    input logic [    NUM_CORES-1:0] late_core_select,
    input logic [EGRESS_SLOT_W-1:0] late_slot,
    input logic [       LINE_W-1:0] late_data,
    input logic                     late_poison,

    // streams
    output logic      [NUM_CORES-1:0] msg_valid,
    output core_msg_t [NUM_CORES-1:0] msg,
    input  logic      [NUM_CORES-1:0] msg_ready,

    // space
    output logic [NUM_CORES-1:0][  EGRESS_SLOT_W:0] free_count,
    output logic [NUM_CORES-1:0][EGRESS_SLOT_W-1:0] next_slot
);

  localparam int COUNT_W = EGRESS_SLOT_W + 1;

  core_msg_t [NUM_CORES-1:0][EGRESS_DEPTH-1:0] entry;
  logic [NUM_CORES-1:0][EGRESS_DEPTH-1:0] data_ready;
  logic [NUM_CORES-1:0][EGRESS_SLOT_W-1:0] read_ptr;
  logic [NUM_CORES-1:0][EGRESS_SLOT_W-1:0] write_ptr;
  logic [NUM_CORES-1:0][COUNT_W-1:0] count;
  logic [NUM_CORES-1:0] pop;
  logic [NUM_CORES-1:0][1:0] pushes;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      msg_valid[c] = (count[c] != '0) && data_ready[c][read_ptr[c]];
      msg[c] = entry[c][read_ptr[c]];
      pop[c] = msg_valid[c] && msg_ready[c];
      pushes[c] = 2'(alloc_first[c].valid) + 2'(alloc_second[c].valid);
      free_count[c] = COUNT_W'(EGRESS_DEPTH) - count[c];
      next_slot[c] = write_ptr[c] + EGRESS_SLOT_W'(pushes[c]);
    end
  end

  // SRAM DATA
  // A message with SRAM data takes its slot in P4 and its line in P5, once the read has been
  // checked. The slots of the P5 pass are kept here.
  logic [NUM_CORES-1:0] sram_first;
  logic [NUM_CORES-1:0] sram_second;
  logic [NUM_CORES-1:0][EGRESS_SLOT_W-1:0] sram_first_slot;
  logic [NUM_CORES-1:0][EGRESS_SLOT_W-1:0] sram_second_slot;
  logic [NUM_CORES-1:0] sram_first_poison;  // poison bit of the way, from P4
  logic [NUM_CORES-1:0] sram_second_poison;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sram_first  <= '0;
      sram_second <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        sram_first[c]  <= alloc_first[c].valid && alloc_first[c].source == DATA_SRAM;
        sram_second[c] <= alloc_second[c].valid && alloc_second[c].source == DATA_SRAM;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      sram_first_slot[c] <= write_ptr[c];
      sram_second_slot[c] <= write_ptr[c] + EGRESS_SLOT_W'(alloc_first[c].valid);
      sram_first_poison[c] <= alloc_first[c].msg.poison;
      sram_second_poison[c] <= alloc_second[c].msg.poison;
    end
  end

  // SLOTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr <= '0;
      write_ptr <= '0;
      count <= '0;
      data_ready <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        logic [EGRESS_SLOT_W-1:0] second_slot;
        second_slot = write_ptr[c] + EGRESS_SLOT_W'(alloc_first[c].valid);
        if (pop[c]) begin
          read_ptr[c] <= read_ptr[c] + EGRESS_SLOT_W'(1);
          data_ready[c][read_ptr[c]] <= 1'b0;
        end
        if (alloc_first[c].valid) begin
          data_ready[c][write_ptr[c]] <= alloc_first[c].source == DATA_NONE;
        end
        if (alloc_second[c].valid) begin
          data_ready[c][second_slot] <= alloc_second[c].source == DATA_NONE;
        end
        if (sram_first[c]) data_ready[c][sram_first_slot[c]] <= !sram_hold[c];
        if (sram_second[c]) data_ready[c][sram_second_slot[c]] <= 1'b1;
        if (mram_valid && mram_core_select[c] && !mram_hold) data_ready[c][mram_slot] <= 1'b1;
        if (late_valid && late_core_select[c]) data_ready[c][late_slot] <= 1'b1;
        write_ptr[c] <= write_ptr[c] + EGRESS_SLOT_W'(pushes[c]);
        count[c] <= count[c] + COUNT_W'(pushes[c]) - COUNT_W'(pop[c]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      logic [EGRESS_SLOT_W-1:0] second_slot;
      second_slot = write_ptr[c] + EGRESS_SLOT_W'(alloc_first[c].valid);
      if (alloc_first[c].valid) entry[c][write_ptr[c]] <= alloc_first[c].msg;
      if (alloc_second[c].valid) entry[c][second_slot] <= alloc_second[c].msg;
      // A line that is poisoned in its way state answers with poison even when its code is
      // good, as after a demotion or a poisoning scrub.
      if (sram_first[c]) begin
        entry[c][sram_first_slot[c]].data   <= sram_data;
        entry[c][sram_first_slot[c]].poison <= sram_first_poison[c] || sram_poison;
      end
      if (sram_second[c]) begin
        entry[c][sram_second_slot[c]].data   <= sram_data;
        entry[c][sram_second_slot[c]].poison <= sram_second_poison[c] || sram_poison;
      end
      if (mram_valid && mram_core_select[c]) begin
        entry[c][mram_slot].data   <= mram_data;
        entry[c][mram_slot].poison <= entry[c][mram_slot].poison || mram_poison;
      end
      if (late_valid && late_core_select[c]) begin
        entry[c][late_slot].data   <= late_data;
        entry[c][late_slot].poison <= late_poison;
      end
    end
  end

endmodule
