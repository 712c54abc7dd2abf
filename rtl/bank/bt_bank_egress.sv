// Ordered response and snoop streams, one per core, with late data fill.
module bt_bank_egress
  import bt_pkg::*;
  import bt_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // P4 allocations, first the response then a snoop
    input egress_alloc_t [NUM_CORES-1:0] alloc_first,
    input egress_alloc_t [NUM_CORES-1:0] alloc_second,
    input logic          [   LINE_W-1:0] sram_data,
    input logic                          sram_poison,
    input logic          [NUM_CORES-1:0] sram_hold,     // the reply waits for a refetch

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

  function automatic core_msg_t with_data(input core_msg_t base, input data_source_e source,
                                          input logic [LINE_W-1:0] line, input logic poison);
    core_msg_t result;
    result = base;
    if (source == DATA_SRAM) begin
      result.data   = line;
      result.poison = poison;
    end
    return result;
  endfunction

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
          data_ready[c][write_ptr[c]] <= alloc_first[c].source != DATA_MRAM && !sram_hold[c];
        end
        if (alloc_second[c].valid) begin
          data_ready[c][second_slot] <= alloc_second[c].source != DATA_MRAM;
        end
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
      if (alloc_first[c].valid) begin
        entry[c][write_ptr[c]] <=
            with_data(alloc_first[c].msg, alloc_first[c].source, sram_data, sram_poison);
      end
      if (alloc_second[c].valid) begin
        entry[c][second_slot] <=
            with_data(alloc_second[c].msg, alloc_second[c].source, sram_data, sram_poison);
      end
      if (mram_valid && mram_core_select[c]) begin
        entry[c][mram_slot].data   <= mram_data;
        entry[c][mram_slot].poison <= mram_poison;
      end
      if (late_valid && late_core_select[c]) begin
        entry[c][late_slot].data   <= late_data;
        entry[c][late_slot].poison <= late_poison;
      end
    end
  end

endmodule
