// P3 placement region and victim way of an allocating pass.
module bt_bank_victim
  import bt_pkg::*;
  import bt_bank_pkg::*;
(
    // request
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

    // candidates registered in P2, and the row for the victim's own state
    input victim_candidates_t                candidates,
    input way_state_t         [NUM_WAYS-1:0] state,
    input logic               [NUM_WAYS-1:0] way_valid,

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
  logic [SRAM_PAIRS-1:0] pair_usable;
  logic sram_usable;
  logic mram_usable;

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

    // A pair taken out of allocation after P2 is dropped here.
    for (int p = 0; p < SRAM_PAIRS; p++) pair_usable[p] = candidates.pair[p].usable && !pair_off[p];
    sram_usable = pair_usable != '0;
    mram_usable = candidates.mram.usable;

    // A region with no usable way falls back to the other one, then to bypass.
    region = preferred;
    if (preferred == REGION_SRAM && !sram_usable) begin
      region = mram_usable ? REGION_MRAM : REGION_BYPASS;
    end else if (preferred == REGION_MRAM && !mram_usable) begin
      region = (sram_usable && !mram_only) ? REGION_SRAM : REGION_BYPASS;
    end
  end

  assign bypass = region == REGION_BYPASS;

  // VICTIM
  // The two pair winners are compared in the order of the P2 choice: invalid first (pair 0
  // ahead), then lower frequency, then the older way, and pair 1 on a tie.
  logic first_found;
  logic second_found;
  logic second_wins;

  always_comb begin
    first_found  = candidates.pair[0].found && !pair_off[0];
    second_found = candidates.pair[1].found && !pair_off[1];
    if (!first_found) second_wins = 1'b1;
    else if (!second_found) second_wins = 1'b0;
    else if (candidates.pair[0].invalid || candidates.pair[1].invalid)
      second_wins = !candidates.pair[0].invalid;
    else if (candidates.pair[0].frequency != candidates.pair[1].frequency)
      second_wins = candidates.pair[1].frequency < candidates.pair[0].frequency;
    else second_wins = candidates.pair[1].age >= candidates.pair[0].age;

    case (region)
      REGION_SRAM: begin
        victim_found = first_found || second_found;
        victim_way = second_wins ? candidates.pair[1].way : candidates.pair[0].way;
        held_by_backinv = (candidates.pair[0].backinv && !pair_off[0]) || (candidates.pair[1].backinv && !pair_off[1]);
      end
      REGION_MRAM: begin
        victim_found = candidates.mram.found;
        victim_way = candidates.mram.way;
        held_by_backinv = candidates.mram.backinv;
      end
      REGION_BYPASS: begin
        victim_found = 1'b0;
        victim_way = '0;
        held_by_backinv = 1'b0;
      end
      default: begin
        victim_found = 1'b0;
        victim_way = '0;
        held_by_backinv = 1'b0;
      end
    endcase
    if (!victim_found) victim_way = '0;
    victim_valid = way_valid[victim_way];
    victim_dirty = victim_valid && state[victim_way].dirty;
  end

endmodule
