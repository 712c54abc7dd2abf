// P3 placement region and victim way of an allocating pass.
module bt_bank_victim
  import bt_pkg::*;
(
    // request
    input logic [CORE_W-1:0] core,
    input logic static_mram,  // the static rule places the line in MRAM
    input logic force_sram,  // moves an MRAM line into SRAM
    input logic mram_only,  // a demoted line, which has no other place than MRAM
    // Only the fields for the placement and the way masks are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input bank_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic over_threshold,
    input logic [SRAM_PAIRS-1:0] pair_off,  // pairs out of allocation
    input place_decision_t decision,
    input logic [3:0] bypass_count,

    // row, with the held vectors registered in P2
    input way_state_t [NUM_WAYS-1:0]            state,
    input logic       [NUM_WAYS-1:0][WAY_W-1:0] age,
    input logic       [NUM_WAYS-1:0]            way_valid,
    input logic       [NUM_WAYS-1:0]            way_held,    // named by an MSHR of the set
    input logic       [NUM_WAYS-1:0]            way_backinv, // line under back-invalidation

    // choice
    output logic             bypass,
    output logic             victim_found,
    output logic             held_by_backinv,  // a usable way waits for a back-invalidation
    output logic [WAY_W-1:0] victim_way,
    output logic             victim_valid,
    output logic             victim_dirty,
    output logic             learned_dead
);

  typedef enum logic [1:0] {
    REGION_SRAM   = 2'd0,
    REGION_MRAM   = 2'd1,
    REGION_BYPASS = 2'd2
  } region_e;

  // REGION
  region_e preferred;
  region_e region;
  logic [SRAM_WAYS-1:0] sram_usable;
  logic [MRAM_WAYS-1:0] mram_usable;

  // A dead signature bypasses whether or not its weights are trained, and the one bypass
  // decision in 16 that allocates follows the static rule.
  assign learned_dead = cfg.place_learned && decision.dead;

  always_comb begin
    if (learned_dead) begin
      preferred = (bypass_count != 4'hf) ? REGION_BYPASS : static_mram ? REGION_MRAM : REGION_SRAM;
    end else if (cfg.place_learned && decision.valid) begin
      preferred = decision.mram ? REGION_MRAM : REGION_SRAM;
    end else begin
      preferred = static_mram ? REGION_MRAM : REGION_SRAM;
    end
    if (preferred == REGION_MRAM && over_threshold) preferred = REGION_SRAM;
    if (force_sram) preferred = REGION_SRAM;
    if (mram_only) preferred = REGION_MRAM;

    for (int w = 0; w < SRAM_WAYS; w++) begin
      sram_usable[w] = cfg.sram_way_mask[core][w] && !state[w].retired && !pair_off[w/2];
    end
    for (int w = 0; w < MRAM_WAYS; w++) begin
      mram_usable[w] = cfg.mram_way_mask[core][w] && !state[SRAM_WAYS+w].retired;
    end

    // A region with no usable way falls back to the other one, then to bypass.
    region = preferred;
    if (preferred == REGION_SRAM && sram_usable == '0) begin
      region = (mram_usable != '0) ? REGION_MRAM : REGION_BYPASS;
    end else if (preferred == REGION_MRAM && mram_usable == '0) begin
      region = (sram_usable != '0 && !mram_only) ? REGION_SRAM : REGION_BYPASS;
    end
  end

  assign bypass = region == REGION_BYPASS;

  // HELD WAYS
  logic [NUM_WAYS-1:0] usable;
  logic [NUM_WAYS-1:0] candidates;

  always_comb begin
    case (region)
      REGION_SRAM:   usable = {{MRAM_WAYS{1'b0}}, sram_usable};
      REGION_MRAM:   usable = {mram_usable, {SRAM_WAYS{1'b0}}};
      REGION_BYPASS: usable = '0;
      default:       usable = '0;
    endcase
    candidates = usable & ~way_held & ~way_backinv;
    held_by_backinv = (usable & way_backinv) != '0;
  end

  // VICTIM
  // Invalid ways first, then the oldest of the ways with the lowest frequency, highest way on
  // a tie. Each way is tested against all others at once, so the choice is a flat tree.
  logic [NUM_WAYS-1:0] invalid_candidates;
  logic [2:0] frequency_present;
  logic [1:0] lowest;
  logic [NUM_WAYS-1:0] lowest_candidates;
  logic [NUM_WAYS-1:0] oldest;
  logic [NUM_WAYS-1:0] chosen;

  always_comb begin
    invalid_candidates = candidates & ~way_valid;
    frequency_present  = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      for (int f = 0; f < 3; f++) begin
        if (candidates[w] && state[w].frequency == 2'(f)) frequency_present[f] = 1'b1;
      end
    end
    lowest = frequency_present[0] ? 2'd0 : frequency_present[1] ? 2'd1
        : frequency_present[2] ? 2'd2 : 2'd3;
    for (int w = 0; w < NUM_WAYS; w++) begin
      lowest_candidates[w] = candidates[w] && state[w].frequency == lowest;
    end

    for (int w = 0; w < NUM_WAYS; w++) begin
      oldest[w] = lowest_candidates[w];
      for (int v = 0; v < NUM_WAYS; v++) begin
        if (v < w && lowest_candidates[v] && age[v] > age[w]) oldest[w] = 1'b0;
        if (v > w && lowest_candidates[v] && age[v] >= age[w]) oldest[w] = 1'b0;
      end
    end
    chosen = invalid_candidates != '0 ? invalid_candidates & ~(invalid_candidates - 1'b1) : oldest;

    victim_found = candidates != '0;
    victim_way = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      logic [WAY_W-1:0] index;
      index = WAY_W'(w);
      if (chosen[w]) victim_way = victim_way | index;
    end
    victim_valid = way_valid[victim_way];
    victim_dirty = victim_valid && state[victim_way].dirty;
  end

endmodule
