// P2 victim candidates of a pass, one per SRAM pair and one in the MRAM region.
module bt_bank_candidates
  import bt_pkg::*;
  import bt_bank_pkg::*;
(
    input logic      [CORE_W-1:0] core,
    // Only the way masks are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input bank_cfg_t              cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // P2 row
    input way_state_t [NUM_WAYS-1:0]            state,
    input logic       [NUM_WAYS-1:0][WAY_W-1:0] age,
    input logic       [NUM_WAYS-1:0]            way_valid,
    input logic       [NUM_WAYS-1:0]            way_held,    // named by an MSHR or a swap
    input logic       [NUM_WAYS-1:0]            way_backinv,

    output victim_candidates_t candidates
);

  localparam logic [NUM_WAYS-1:0] MRAM_GROUP = {{MRAM_WAYS{1'b1}}, {SRAM_WAYS{1'b0}}};

  logic [NUM_WAYS-1:0] usable;

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (w < SRAM_WAYS) usable[w] = cfg.sram_way_mask[core][w] && !state[w].retired;
      else usable[w] = cfg.mram_way_mask[core][w-SRAM_WAYS] && !state[w].retired;
    end
  end

  // BEST WAY OF A GROUP
  // Invalid ways first, lowest way first, then the oldest of the ways with the lowest
  // frequency, highest way on a tie. Each way is tested against all others at once, so the
  // choice is a flat tree. P3 compares the two pair winners in the same order.
  function automatic victim_group_t best(input logic [NUM_WAYS-1:0] group);
    victim_group_t result;
    logic [NUM_WAYS-1:0] members;
    logic [NUM_WAYS-1:0] free;
    logic [NUM_WAYS-1:0] invalid_free;
    logic [2:0] frequency_present;
    logic [1:0] lowest;
    logic [NUM_WAYS-1:0] lowest_free;
    logic [NUM_WAYS-1:0] oldest;
    logic [NUM_WAYS-1:0] chosen;

    members = usable & group;
    free = members & ~way_held & ~way_backinv;
    invalid_free = free & ~way_valid;
    frequency_present = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      for (int f = 0; f < 3; f++) begin
        if (free[w] && state[w].frequency == 2'(f)) frequency_present[f] = 1'b1;
      end
    end
    lowest = frequency_present[0] ? 2'd0 : frequency_present[1] ? 2'd1
        : frequency_present[2] ? 2'd2 : 2'd3;
    for (int w = 0; w < NUM_WAYS; w++) begin
      lowest_free[w] = free[w] && state[w].frequency == lowest;
    end
    for (int w = 0; w < NUM_WAYS; w++) begin
      oldest[w] = lowest_free[w];
      for (int v = 0; v < NUM_WAYS; v++) begin
        if (v < w && lowest_free[v] && age[v] > age[w]) oldest[w] = 1'b0;
        if (v > w && lowest_free[v] && age[v] >= age[w]) oldest[w] = 1'b0;
      end
    end
    chosen = invalid_free != '0 ? invalid_free & ~(invalid_free - 1'b1) : oldest;

    result = '0;
    result.usable = members != '0;
    result.found = free != '0;
    result.backinv = (members & way_backinv) != '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (chosen[w]) begin
        result.way = WAY_W'(w);
        result.invalid = !way_valid[w];
        result.frequency = state[w].frequency;
        result.age = age[w];
      end
    end
    return result;
  endfunction

  always_comb begin
    for (int p = 0; p < SRAM_PAIRS; p++) begin
      candidates.pair[p] = best(NUM_WAYS'(2'b11) << (2 * p));
    end
    candidates.mram = best(MRAM_GROUP);
  end

endmodule
