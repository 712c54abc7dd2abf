// P3 row lookup of a pass: hit, snoop-filter view, placement region, victim and table picks.
module bt_bank_lookup
  import bt_pkg::*;
  import bt_bank_pkg::*;
  import bt_migrate_pkg::*;
(
    // Records arrive whole, and the lookup reads only the fields it needs.
    /* verilator lint_off UNUSEDSIGNAL */
    input pass_t                      pass,
    input bank_cfg_t                  cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       over_threshold,
    input logic      [SRAM_PAIRS-1:0] pair_off,
    input logic      [ NUM_CORES-1:0] core_bit,

    // L2 row, hit way and victim candidates registered in P2
    input way_state_t         [NUM_WAYS-1:0] state,
    input logic               [NUM_WAYS-1:0] tag_uncorrectable,
    input logic               [NUM_WAYS-1:0] way_match,
    input logic               [   WAY_W-1:0] match_way,
    input victim_candidates_t                candidates,

    // snoop-filter row
    input logic [ SF_WAYS-1:0]                sf_exclusive,
    input logic [ SF_WAYS-1:0][NUM_CORES-1:0] sf_presence,
    input logic                               sf_hit,
    input logic [SF_WAY_W-1:0]                sf_hit_way,

    // placement
    input place_decision_t       decision,
    input logic            [3:0] bypass_count,

    // address matches and tables
    input logic  [          MSHRS-1:0]                     mshr_match,
    input logic  [BACKINV_ENTRIES-1:0]                     backinv_match,
    input logic  [ REPLAY_ENTRIES-1:0]                     replay_match,
    input logic  [ REPLAY_ENTRIES-1:0][REPLAY_ENTRIES-1:0] replay_older,
    input logic  [MIGRATE_BUFFERS-1:0]                     migrate_set,
    input logic                                            migrate_room,
    input mshr_t [          MSHRS-1:0]                     mshr,
    input logic  [          MSHRS-1:0]                     mshr_free,
    input logic  [BACKINV_ENTRIES-1:0]                     backinv_free,

    // lookup
    output logic       [NUM_WAYS-1:0] way_valid,
    output way_state_t [NUM_WAYS-1:0] row_state,  // as read, with uncorrectable ways dropped
    output logic                      l2_hit,
    output logic       [   WAY_W-1:0] hit_way,
    output way_state_t                hit_state,
    output logic                      hit_mram,

    // snoop-filter view
    output logic [NUM_CORES-1:0] presence,
    output logic                 exclusive,
    output logic [NUM_CORES-1:0] others,
    output logic                 listed,

    // placement and victim
    output logic             partner_choice,
    output logic             move_to_sram,
    output logic             bypass,
    output logic             victim_found,
    output logic             held_by_backinv,
    output logic [WAY_W-1:0] victim_way,
    output logic             victim_valid,
    output logic             victim_dirty,
    output logic             learned_dead,
    output logic             sram_region,
    output logic             demote_ok,

    // table picks
    output logic  [BACKINV_W-1:0] bi_index,
    output logic                  bi_free_found,
    output logic  [   MSHR_W-1:0] mshr_index,
    output logic                  mshr_free_found,
    output logic  [   MSHR_W-1:0] match_index,
    output logic  [ REPLAY_W-1:0] replay_block,
    output logic                  replay_blocked,
    output logic  [BACKINV_W-1:0] backinv_index,
    output mshr_t                 match_entry,
    output mshr_t                 current
);

  // L2 LOOKUP
  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      way_valid[w] = state[w].state != MESI_I && !tag_uncorrectable[w];
      row_state[w] = tag_uncorrectable[w] ? '0 : state[w];
    end
    l2_hit = |way_match;
    hit_way = match_way;
    hit_state = state[hit_way];
    hit_mram = hit_way >= WAY_W'(SRAM_WAYS);
  end

  // SNOOP-FILTER VIEW
  always_comb begin
    presence = sf_hit ? sf_presence[sf_hit_way] : '0;
    exclusive = sf_hit && sf_exclusive[sf_hit_way];
    others = presence & ~core_bit;
    listed = |(presence & core_bit);
  end

  // PLACEMENT AND VICTIM
  // A WriteBack that hits MRAM above the write-queue threshold moves the line into SRAM.
  logic static_mram;

  // A write hit in MRAM looks for its swap partner by victim choice in the SRAM region, and a
  // demotion commit for its way in the MRAM region only.
  logic migrate_pass;
  logic demote_pass;

  assign migrate_pass = pass.source == SOURCE_MIGRATE;
  assign demote_pass = migrate_pass && pass.migrate.kind == 2'(STEP_DEMOTE);
  assign partner_choice = l2_hit && hit_mram
      && (((pass.source == SOURCE_CORE || pass.source == SOURCE_REPLAY)
           && pass.opcode == REQ_WRITE_BACK)
          || (pass.source == SOURCE_MSHR && pass.opcode == REQ_ATOMIC));

  assign static_mram = pass.opcode == REQ_READ_SHARED
      || (pass.opcode == REQ_CLEAN_UNIQUE && !listed) || pass.prefetch;
  assign move_to_sram = pass.opcode == REQ_WRITE_BACK && l2_hit && hit_mram && over_threshold;

  bt_bank_victim u_victim (
      .static_mram    (static_mram),
      .force_sram     (move_to_sram || partner_choice),
      .mram_only      (demote_pass),
      .cfg            (cfg),
      .over_threshold (over_threshold),
      .pair_off       (pair_off),
      .decision       (decision),
      .bypass_count   (bypass_count),
      .candidates     (candidates),
      .state          (state),
      .way_valid      (way_valid),
      .bypass         (bypass),
      .victim_found   (victim_found),
      .held_by_backinv(held_by_backinv),
      .victim_way     (victim_way),
      .victim_valid   (victim_valid),
      .victim_dirty   (victim_dirty),
      .learned_dead   (learned_dead)
  );

  assign sram_region = victim_found && victim_way < WAY_W'(SRAM_WAYS);

  // TABLE PICKS
  always_comb begin
    mshr_index = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (mshr_free[m]) mshr_index = MSHR_W'(m);
    end
    mshr_free_found = |mshr_free;
    bi_index = '0;
    for (int b = BACKINV_ENTRIES - 1; b >= 0; b--) if (backinv_free[b]) bi_index = BACKINV_W'(b);
    bi_free_found = |backinv_free;
    match_index   = '0;
    for (int m = MSHRS - 1; m >= 0; m--) if (mshr_match[m]) match_index = MSHR_W'(m);
    match_entry = mshr[match_index];
    current = mshr[pass.index[MSHR_W-1:0]];
    backinv_index = '0;
    for (int b = BACKINV_ENTRIES - 1; b >= 0; b--) begin
      if (backinv_match[b]) backinv_index = BACKINV_W'(b);
    end

    // Requests for one line replay in arrival order, behind the youngest earlier one.
    replay_blocked = 1'b0;
    replay_block   = '0;
    for (int i = 0; i < REPLAY_ENTRIES; i++) begin
      logic earlier;
      logic youngest;
      earlier = replay_match[i]
          && (pass.source == SOURCE_CORE || replay_older[i][pass.index[REPLAY_W-1:0]]);
      youngest = 1'b1;
      for (int j = 0; j < REPLAY_ENTRIES; j++) begin
        if (j != i && replay_match[j] && replay_older[i][j]
            && (pass.source == SOURCE_CORE || replay_older[j][pass.index[REPLAY_W-1:0]])) begin
          youngest = 1'b0;
        end
      end
      if (earlier && youngest) begin
        replay_blocked = 1'b1;
        replay_block   = REPLAY_W'(i);
      end
    end
  end

  // DEMOTION
  // A demotion must be taken by the engine, so it needs a free buffer, none for this set, room
  // in the write queue and an MRAM way that the core may use.
  assign demote_ok = migrate_room && migrate_set == '0 && !over_threshold && candidates.mram.usable;

endmodule
