// Sixteen 64-bit event counters, the last one accumulating the energy estimate.
module bt_regs_counters
  import bt_pkg::*;
#(
    parameter int COUNTERS = 16
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  bank_events_t [       NUM_BANKS-1:0]                      events,
    input  logic         [                 7:0][ENERGY_WEIGHT_W-1:0] energy_weight,
    input  logic                                                     write_lo,
    input  logic                                                     write_hi,
    input  logic         [$clog2(COUNTERS)-1:0]                      write_index,
    input  logic         [                31:0]                      write_value,
    output logic         [        COUNTERS-1:0][               63:0] value,
    output logic                                                     overflow
);

  localparam int EnergyCounter = COUNTERS - 1;
  localparam int TagCounter = COUNTERS - 2;
  localparam int WeightW = ENERGY_WEIGHT_W;

  // energy weight order, as in the register map
  localparam int ESramRd = 0;
  localparam int ESramWr = 1;
  localparam int EMramRd = 2;
  localparam int EMramWr = 3;
  localparam int ETagRd = 4;
  localparam int ETagWr = 5;
  localparam int EMemRd = 6;
  localparam int EMemWr = 7;

  // EVENT REGISTER
  bank_events_t [NUM_BANKS-1:0] events_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events_q <= '0;
    end else begin
      events_q <= events;
    end
  end

  // EVENT COUNTS
  logic [COUNTERS-1:0][NUM_BANKS-1:0] pulses;
  logic [COUNTERS-2:0][3:0] count_q;  // events of one cycle, at most eight tag accesses

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      pulses[0][bank]  = events_q[bank].read_hit_sram;
      pulses[1][bank]  = events_q[bank].read_hit_mram;
      pulses[2][bank]  = events_q[bank].write_hit_sram;
      pulses[3][bank]  = events_q[bank].write_hit_mram;
      pulses[4][bank]  = events_q[bank].demand_miss;
      pulses[5][bank]  = events_q[bank].write_back;
      pulses[6][bank]  = events_q[bank].mem_write;
      pulses[7][bank]  = events_q[bank].snoop_sent;
      pulses[8][bank]  = events_q[bank].back_invalidation;
      pulses[9][bank]  = |events_q[bank].mram_writes;
      pulses[10][bank] = events_q[bank].migration;
      pulses[11][bank] = events_q[bank].bypass;
      pulses[12][bank] = events_q[bank].ecc_corrected;
      pulses[13][bank] = events_q[bank].ecc_uncorrectable;
      pulses[14][bank] = events_q[bank].tag_read;
      pulses[15][bank] = events_q[bank].tag_write;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      for (int counter = 0; counter < COUNTERS - 1; counter++) begin
        logic [3:0] sum;
        sum = '0;
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          sum = sum + 4'(pulses[counter][bank]);
          if (counter == TagCounter) begin
            sum = sum + 4'(pulses[COUNTERS-1][bank]);
          end
        end
        count_q[counter] <= sum;
      end
    end
  end

  // ENERGY TREE
  // One adder level per stage: eight weighted events per bank are summed in pairs over three
  // stages, then the four banks over two more.
  logic [NUM_BANKS-1:0][        7:0][WeightW-1:0] weighted;
  logic [NUM_BANKS-1:0][        3:0][  WeightW:0] pair_q;
  logic [NUM_BANKS-1:0][        1:0][WeightW+1:0] quad_q;
  logic [NUM_BANKS-1:0][WeightW+2:0]              bank_sum_q;
  logic [          1:0][WeightW+3:0]              half_sum_q;
  logic [  WeightW+4:0]                           energy_q;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      weighted[bank][0] = events_q[bank].read_hit_sram ? energy_weight[ESramRd] : '0;
      weighted[bank][1] = events_q[bank].write_hit_sram ? energy_weight[ESramWr] : '0;
      weighted[bank][2] = events_q[bank].read_hit_mram ? energy_weight[EMramRd] : '0;
      weighted[bank][3] = |events_q[bank].mram_writes ? energy_weight[EMramWr] : '0;
      weighted[bank][4] = events_q[bank].tag_read ? energy_weight[ETagRd] : '0;
      weighted[bank][5] = events_q[bank].tag_write ? energy_weight[ETagWr] : '0;
      weighted[bank][6] = events_q[bank].demand_miss ? energy_weight[EMemRd] : '0;
      weighted[bank][7] = events_q[bank].mem_write ? energy_weight[EMemWr] : '0;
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
  // The low word adds the increment and the high word takes its carry one cycle later, so
  // no 64-bit adder is needed. A write to a counter wins over the events of that cycle.
  logic [COUNTERS-1:0][31:0] low_q;
  logic [COUNTERS-1:0][31:0] high_q;
  logic [COUNTERS-1:0]       carry_q;
  logic [COUNTERS-1:0][31:0] increment;
  logic [COUNTERS-1:0]       wrap;

  always_comb begin
    for (int counter = 0; counter < COUNTERS - 1; counter++) begin
      increment[counter] = 32'(count_q[counter]);
    end
    increment[EnergyCounter] = 32'(energy_q);
    for (int counter = 0; counter < COUNTERS; counter++) begin
      wrap[counter] = carry_q[counter] && high_q[counter] == '1 &&
                      !(write_hi && int'(write_index) == counter);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_q   <= '0;
      high_q  <= '0;
      carry_q <= '0;
    end else begin
      for (int counter = 0; counter < COUNTERS; counter++) begin
        if (write_lo && int'(write_index) == counter) begin
          low_q[counter]   <= write_value;
          carry_q[counter] <= 1'b0;
        end else begin
          {carry_q[counter], low_q[counter]} <= {1'b0, low_q[counter]} + {1'b0, increment[counter]};
        end
        if (write_hi && int'(write_index) == counter) begin
          high_q[counter] <= write_value;
        end else begin
          high_q[counter] <= high_q[counter] + 32'(carry_q[counter]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow <= 1'b0;
    end else begin
      overflow <= |wrap;
    end
  end

  always_comb begin
    for (int counter = 0; counter < COUNTERS; counter++) begin
      value[counter] = {high_q[counter], low_q[counter]};
    end
  end

endmodule
