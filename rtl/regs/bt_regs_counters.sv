// Event counters with the running energy estimate, and the PERF counters.
module bt_regs_counters
  import bt_pkg::*;
#(
    parameter int COUNTERS = 16,
    parameter int PERF_COUNTERS = 4
) (
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    input  bank_events_t [            NUM_BANKS-1:0]                      events,
    input  logic         [            NUM_CORES-1:0]                      prefetch_issued,
    input  logic         [            NUM_CORES-1:0]                      prefetch_dropped,
    input  logic         [                      7:0][ENERGY_WEIGHT_W-1:0] energy_weight,
    input  logic                                                          write_lo,
    input  logic                                                          write_hi,
    input  logic                                                          write_perf,
    input  logic         [     $clog2(COUNTERS)-1:0]                      write_index,
    input  logic         [$clog2(PERF_COUNTERS)-1:0]                      perf_index,
    input  logic         [                     31:0]                      write_data,
    input  logic         [                      3:0]                      write_strobe,
    output logic         [             COUNTERS-1:0][               63:0] value,
    output logic         [        PERF_COUNTERS-1:0][               31:0] perf_value,
    output logic                                                          overflow
);

  localparam int EnergyCounter = COUNTERS - 1;
  localparam int WeightW = ENERGY_WEIGHT_W;
  localparam int TermW = WeightW + 2;  // four MRAM line reads or writes at the largest weight
  localparam int CountW = 5;  // sixteen MRAM line writes in one cycle

  // energy weight order, as in the register map
  localparam int ESramRd = 0;
  localparam int ESramWr = 1;
  localparam int EMramRd = 2;
  localparam int EMramWr = 3;
  localparam int ETagRd = 4;
  localparam int ETagWr = 5;
  localparam int EMemRd = 6;
  localparam int EMemWr = 7;

  localparam int PerfArrayStall = 0;
  localparam int PerfPlaceStall = 1;
  localparam int PerfPrefetchIssued = 2;
  localparam int PerfPrefetchDropped = 3;

  if (NUM_CORES != NUM_BANKS) begin : g_lanes_error
    $error("bt_regs_counters: PERF pulses share one lane count for banks and cores");
  end

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strobe);
    logic [31:0] bytes;
    for (int lane = 0; lane < 4; lane++) bytes[8*lane+:8] = {8{strobe[lane]}};
    return (old & ~bytes) | (data & bytes);
  endfunction

  // EVENT REGISTER
  bank_events_t [NUM_BANKS-1:0] events_q;
  logic         [NUM_CORES-1:0] prefetch_issued_q;
  logic         [NUM_CORES-1:0] prefetch_dropped_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events_q           <= '0;
      prefetch_issued_q  <= '0;
      prefetch_dropped_q <= '0;
    end else begin
      events_q           <= events;
      prefetch_issued_q  <= prefetch_issued;
      prefetch_dropped_q <= prefetch_dropped;
    end
  end

  // EVENT COUNTS
  // Counter 9 adds each bank's count of finished MRAM line writes, and counter 14 adds tag
  // reads and tag writes.
  logic [COUNTERS-2:0][NUM_BANKS-1:0][2:0] bank_count;
  logic [COUNTERS-2:0][CountW-1:0] count_q;
  logic [PERF_COUNTERS-1:0][NUM_BANKS-1:0] perf_pulses;
  logic [PERF_COUNTERS-1:0][CountW-1:0] perf_count_q;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_count[0][bank] = 3'(events_q[bank].read_hit_sram);
      bank_count[1][bank] = 3'(events_q[bank].read_hit_mram);
      bank_count[2][bank] = 3'(events_q[bank].write_hit_sram);
      bank_count[3][bank] = 3'(events_q[bank].write_hit_mram);
      bank_count[4][bank] = 3'(events_q[bank].demand_miss);
      bank_count[5][bank] = 3'(events_q[bank].write_back);
      bank_count[6][bank] = 3'(events_q[bank].mem_write);
      bank_count[7][bank] = 3'(events_q[bank].snoop_sent);
      bank_count[8][bank] = 3'(events_q[bank].back_invalidation);
      bank_count[9][bank] = events_q[bank].mram_writes;
      bank_count[10][bank] = 3'(events_q[bank].migration);
      bank_count[11][bank] = 3'(events_q[bank].bypass);
      bank_count[12][bank] = 3'(events_q[bank].ecc_corrected);
      bank_count[13][bank] = 3'(events_q[bank].ecc_uncorrectable);
      bank_count[14][bank] = 3'(events_q[bank].tag_read) + 3'(events_q[bank].tag_write);
      perf_pulses[PerfArrayStall][bank] = events_q[bank].array_stall;
      perf_pulses[PerfPlaceStall][bank] = events_q[bank].place_stall;
    end
    perf_pulses[PerfPrefetchIssued]  = prefetch_issued_q;
    perf_pulses[PerfPrefetchDropped] = prefetch_dropped_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q      <= '0;
      perf_count_q <= '0;
    end else begin
      for (int counter = 0; counter < COUNTERS - 1; counter++) begin
        logic [CountW-1:0] sum;
        sum = '0;
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          sum = sum + CountW'(bank_count[counter][bank]);
        end
        count_q[counter] <= sum;
      end
      for (int counter = 0; counter < PERF_COUNTERS; counter++) begin
        perf_count_q[counter] <= CountW'($countones(perf_pulses[counter]));
      end
    end
  end

  // ENERGY WEIGHTS
  // The weights are registered with three times E_MRAM_RD and E_MRAM_WR next to them, so that
  // up to four MRAM line reads or writes of a bank are weighted by a multiplexer alone.
  logic [7:0][WeightW-1:0] weight_q;
  logic [WeightW+1:0] mram_read_triple_q;
  logic [WeightW+1:0] mram_write_triple_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      weight_q            <= '0;
      mram_read_triple_q  <= '0;
      mram_write_triple_q <= '0;
    end else begin
      weight_q <= energy_weight;
      mram_read_triple_q <= {2'b00, energy_weight[EMramRd]} + {1'b0, energy_weight[EMramRd], 1'b0};
      mram_write_triple_q <= {2'b00, energy_weight[EMramWr]} + {1'b0, energy_weight[EMramWr], 1'b0};
    end
  end

  // ENERGY TREE
  // One adder level per stage: eight weighted events per bank are summed in pairs over three
  // stages, then the four banks over two more.
  logic [NUM_BANKS-1:0][      7:0][TermW-1:0] weighted;
  logic [NUM_BANKS-1:0][      3:0][  TermW:0] pair_q;
  logic [NUM_BANKS-1:0][      1:0][TermW+1:0] quad_q;
  logic [NUM_BANKS-1:0][TermW+2:0]            bank_sum_q;
  logic [          1:0][TermW+3:0]            half_sum_q;
  logic [    TermW+4:0]                       energy_q;

  function automatic logic [TermW-1:0] weigh(input logic event_pulse,
                                             input logic [WeightW-1:0] weight);
    return event_pulse ? TermW'(weight) : '0;
  endfunction

  // up to four accesses of one kind, with three times the weight precomputed
  function automatic logic [TermW-1:0] weigh_count(input logic [2:0] count,
                                                   input logic [WeightW-1:0] weight,
                                                   input logic [WeightW+1:0] triple);
    case (count)
      3'd0: return '0;
      3'd1: return TermW'(weight);
      3'd2: return TermW'({weight, 1'b0});
      3'd3: return triple;
      default: return {weight, 2'b00};
    endcase
  endfunction

  // Counter 15 weighs the array and memory accesses themselves, not the hits.
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      weighted[bank][0] = weigh(events_q[bank].sram_read, weight_q[ESramRd]);
      weighted[bank][1] = weigh(events_q[bank].sram_write, weight_q[ESramWr]);
      weighted[bank][2] = weigh_count(events_q[bank].mram_reads, weight_q[EMramRd],
                                      mram_read_triple_q);
      weighted[bank][3] = weigh_count(events_q[bank].mram_writes, weight_q[EMramWr],
                                      mram_write_triple_q);
      weighted[bank][4] = weigh(events_q[bank].tag_read, weight_q[ETagRd]);
      weighted[bank][5] = weigh(events_q[bank].tag_write, weight_q[ETagWr]);
      weighted[bank][6] = weigh(events_q[bank].mem_read, weight_q[EMemRd]);
      weighted[bank][7] = weigh(events_q[bank].mem_write, weight_q[EMemWr]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_q     <= '0;
      quad_q     <= '0;
      bank_sum_q <= '0;
      half_sum_q <= '0;
      energy_q   <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int pair = 0; pair < 4; pair++) begin
          pair_q[bank][pair] <= {1'b0, weighted[bank][2*pair]} + {1'b0, weighted[bank][2*pair+1]};
        end
        for (int quad = 0; quad < 2; quad++) begin
          quad_q[bank][quad] <= {1'b0, pair_q[bank][2*quad]} + {1'b0, pair_q[bank][2*quad+1]};
        end
        bank_sum_q[bank] <= {1'b0, quad_q[bank][0]} + {1'b0, quad_q[bank][1]};
      end
      for (int half = 0; half < 2; half++) begin
        half_sum_q[half] <= {1'b0, bank_sum_q[2*half]} + {1'b0, bank_sum_q[2*half+1]};
      end
      energy_q <= {1'b0, half_sum_q[0]} + {1'b0, half_sum_q[1]};
    end
  end

  // COUNTERS
  // Each half has its own adder and the high word takes the low word's carry through a
  // multiplexer (carry select), so the 64-bit value is exact in every cycle. A write replaces
  // the strobed bytes and the increment of the same cycle is added on top.
  logic [COUNTERS-1:0][31:0] low_q;
  logic [COUNTERS-1:0][31:0] high_q;
  logic [COUNTERS-1:0][31:0] increment;
  logic [COUNTERS-1:0][31:0] low_base;
  logic [COUNTERS-1:0][31:0] high_base;
  logic [COUNTERS-1:0][31:0] high_step;
  logic [COUNTERS-1:0][31:0] low_next;
  logic [COUNTERS-1:0][31:0] high_next;
  logic [COUNTERS-1:0]       carry;
  logic [COUNTERS-1:0]       wrap;

  always_comb begin
    for (int counter = 0; counter < COUNTERS - 1; counter++) begin
      increment[counter] = 32'(count_q[counter]);
    end
    increment[EnergyCounter] = 32'(energy_q);
    for (int counter = 0; counter < COUNTERS; counter++) begin
      low_base[counter]  = low_q[counter];
      high_base[counter] = high_q[counter];
      if (write_lo && int'(write_index) == counter) begin
        low_base[counter] = merge(low_q[counter], write_data, write_strobe);
      end
      if (write_hi && int'(write_index) == counter) begin
        high_base[counter] = merge(high_q[counter], write_data, write_strobe);
      end
      {carry[counter], low_next[counter]} = {1'b0, low_base[counter]} + {1'b0, increment[counter]};
      high_step[counter] = high_base[counter] + 32'd1;
      high_next[counter] = carry[counter] ? high_step[counter] : high_base[counter];
      wrap[counter] = carry[counter] && high_base[counter] == '1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_q    <= '0;
      high_q   <= '0;
      overflow <= 1'b0;
    end else begin
      low_q    <= low_next;
      high_q   <= high_next;
      overflow <= |wrap;
    end
  end

  always_comb begin
    for (int counter = 0; counter < COUNTERS; counter++) begin
      value[counter] = {high_q[counter], low_q[counter]};
    end
  end

  // PERF COUNTERS
  logic [PERF_COUNTERS-1:0][31:0] perf_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      perf_q <= '0;
    end else begin
      for (int counter = 0; counter < PERF_COUNTERS; counter++) begin
        if (write_perf && int'(perf_index) == counter) begin
          perf_q[counter] <= merge(perf_q[counter], write_data, write_strobe) +
              32'(perf_count_q[counter]);
        end else begin
          perf_q[counter] <= perf_q[counter] + 32'(perf_count_q[counter]);
        end
      end
    end
  end

  assign perf_value = perf_q;

endmodule
