// P3 decision of one pass: lookup, hazards, request flows, snoops and the pass outcome.
module bt_bank_decide
  import bt_pkg::*;
  import bt_bank_pkg::*;
  import bt_migrate_pkg::*;
#(
    parameter int BANK = 0,
    parameter int SETS = 1024,
    localparam int SET_W = $clog2(SETS),
    localparam int TAG_W = LINE_ADDR_W - 2 - SET_W,
    localparam int SF_SET_W = SET_W - 2,
    localparam int SF_TAG_W = LINE_ADDR_W - 2 - SF_SET_W
) (
    // Records arrive whole, and each flow reads only its own fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input pass_t                      pass,
    input bank_cfg_t                  cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       over_threshold,
    input logic      [    WORD_W-1:0] amo_old,         // atomic old value from the P2 ALU
    input logic      [SRAM_PAIRS-1:0] pair_off,        // pairs out of allocation

    // L2 row
    input logic       [NUM_WAYS-1:0][      TAG_W-1:0] tag,
    input logic       [NUM_WAYS-1:0][SIG_INDEX_W-1:0] sig,
    input logic       [NUM_WAYS-1:0]                  tag_corrected,
    input logic       [NUM_WAYS-1:0]                  tag_uncorrectable,
    input way_state_t [NUM_WAYS-1:0]                  state,
    input logic       [NUM_WAYS-1:0][      WAY_W-1:0] age,
    input logic       [NUM_WAYS-1:0]                  way_match,          // registered in P2
    input logic       [NUM_WAYS-1:0]                  way_held,
    input logic       [NUM_WAYS-1:0]                  way_busy,           // named by a swap
    input logic       [NUM_WAYS-1:0]                  way_backinv,
    input logic                                       step_busy,
    input logic                                       scrub_found,
    input logic       [   WAY_W-1:0]                  scrub_way,

    // snoop-filter row
    input logic [ SF_WAYS-1:0]                sf_valid,
    input logic [ SF_WAYS-1:0]                sf_exclusive,
    input logic [ SF_WAYS-1:0][NUM_CORES-1:0] sf_presence,
    input logic [ SF_WAYS-1:0][ SF_TAG_W-1:0] sf_tag,
    input logic                               sf_hit,
    input logic [SF_WAY_W-1:0]                sf_hit_way,
    input logic                               sf_free_found,
    input logic [SF_WAY_W-1:0]                sf_free_way,
    input logic                               sf_victim_found,
    input logic [SF_WAY_W-1:0]                sf_victim_way,

    // placement
    input place_decision_t       decision,
    input logic            [3:0] bypass_count,

    // address matches from P1
    input logic [          MSHRS-1:0]                     mshr_match,
    input logic                                           write_match,
    input logic [    WRITE_SEQ_W-1:0]                     write_match_seq,
    input logic [BACKINV_ENTRIES-1:0]                     backinv_match,
    input logic [ REPLAY_ENTRIES-1:0]                     replay_match,
    input logic [ REPLAY_ENTRIES-1:0][REPLAY_ENTRIES-1:0] replay_older,
    input logic [MIGRATE_BUFFERS-1:0]                     migrate_line,
    input logic [MIGRATE_BUFFERS-1:0]                     migrate_set,
    input logic                                           migrate_data,
    input logic                                           migrate_room,     // a buffer is free

    // tables and resources
    input mshr_t [MSHRS-1:0] mshr,
    input logic [MSHRS-1:0] mshr_free,
    input backinv_t [BACKINV_ENTRIES-1:0] backinv,
    input logic [BACKINV_ENTRIES-1:0] backinv_free,
    input logic [NUM_CORES-1:0] egress_spare,  // two or more entries free
    input logic [NUM_CORES-1:0][EGRESS_SLOT_W-1:0] egress_next_slot,
    input logic evict_spare,
    input logic [EVICT_W-1:0] evict_next_index,
    input logic [WRITE_SEQ_W-1:0] next_write_seq,

    // outcome
    output logic     commit,
    output logic     wait_replay,
    output blocker_t blocker,

    // migration
    output migrate_req_t       migrate_req,
    output logic         [1:0] migrate_result,  // bt_migrate_pkg::result_e
    output logic               cold_write,      // a swap commit writes its partner line to MRAM

    // row writes
    output way_state_t [NUM_WAYS-1:0]                  new_state,
    output logic       [NUM_WAYS-1:0][      WAY_W-1:0] new_age,
    output logic       [NUM_WAYS-1:0]                  tag_write,
    output logic       [NUM_WAYS-1:0][      TAG_W-1:0] new_tag,
    output logic       [NUM_WAYS-1:0][SIG_INDEX_W-1:0] new_sig,
    output logic       [ SF_WAYS-1:0]                  new_sf_valid,
    output logic       [ SF_WAYS-1:0]                  new_sf_exclusive,
    output logic       [ SF_WAYS-1:0][  NUM_CORES-1:0] new_sf_presence,
    output logic       [ SF_WAYS-1:0][   SF_TAG_W-1:0] new_sf_tag,

    // tables
    output mshr_cmd_t                       mshr_cmd,
    output evict_alloc_t                    evict_alloc,
    output logic                            backinv_alloc,
    output logic          [  BACKINV_W-1:0] backinv_alloc_index,
    output logic          [LINE_ADDR_W-1:0] backinv_alloc_line,
    output logic          [  NUM_CORES-1:0] backinv_alloc_pending,
    output logic                            backinv_alloc_clean,    // CleanShared snoop
    output logic                            backinv_done,
    output egress_alloc_t [  NUM_CORES-1:0] egress_first,
    output egress_alloc_t [  NUM_CORES-1:0] egress_second,

    // data arrays
    output logic                  sram_valid,
    output logic                  sram_write,
    output logic [           1:0] sram_way,
    output logic                  mram_read,
    output logic                  mram_write,
    output logic                  mram_full,
    output logic [MRAM_WAY_W-1:0] mram_way,
    output logic [MRAM_TAG_W-1:0] mram_tag,

    // training and counters
    output logic         [1:0] event_push,
    output place_event_t [1:0] event_data,
    output logic               bypass_tick,
    output bank_events_t       events,
    output logic               refetch_ok,   // the reply reads a clean hit, so it can be refetched

    // tag-row response
    output logic                            tag_rsp_valid,
    output logic [MRAM_WAYS-1:0][TAG_W-1:0] tag_rsp_tag,
    output logic [MRAM_WAYS-1:0]            tag_rsp_line_valid,
    output logic [MRAM_WAYS-1:0]            tag_rsp_dirty,
    output logic [MRAM_WAYS-1:0]            tag_rsp_poison,
    output logic [MRAM_WAYS-1:0]            tag_rsp_retired
);

  // ADDRESS
  logic [TAG_W-1:0] line_tag;
  logic [SF_TAG_W-1:0] line_sf_tag;
  logic [NUM_CORES-1:0] core_bit;
  logic [SIG_INDEX_W-1:0] request_sig;
  logic [WAY_W-1:0] pass_way;

  assign line_tag = pass.line[LINE_ADDR_W-1-:TAG_W];
  assign line_sf_tag = pass.line[LINE_ADDR_W-1-:SF_TAG_W];
  assign core_bit = NUM_CORES'(1) << pass.core;
  assign request_sig = {pass.core, pass.pc[7:0] ^ {4'b0, pass.pc[PC_W-1:8]}};
  assign pass_way = pass.index[WAY_W-1:0];

  // L2 LOOKUP
  logic [NUM_WAYS-1:0] way_valid;
  logic l2_hit;
  logic [WAY_W-1:0] hit_way;
  way_state_t hit_state;
  logic hit_mram;
  way_state_t [NUM_WAYS-1:0] row_state;  // as read, with uncorrectable ways dropped

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      way_valid[w] = state[w].state != MESI_I && !tag_uncorrectable[w];
      row_state[w] = tag_uncorrectable[w] ? '0 : state[w];
    end
    l2_hit  = |way_match;
    hit_way = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) if (way_match[w]) hit_way = WAY_W'(w);
    hit_state = state[hit_way];
    hit_mram  = hit_way >= WAY_W'(SRAM_WAYS);
  end

  // SNOOP-FILTER VIEW
  logic [NUM_CORES-1:0] presence;
  logic exclusive;
  logic [NUM_CORES-1:0] others;
  logic listed;

  always_comb begin
    presence = sf_hit ? sf_presence[sf_hit_way] : '0;
    exclusive = sf_hit && sf_exclusive[sf_hit_way];
    others = presence & ~core_bit;
    listed = |(presence & core_bit);
  end

  // PLACEMENT AND VICTIM
  // A WriteBack that hits MRAM above the write-queue threshold moves the line into SRAM.
  logic static_mram;
  logic move_to_sram;
  logic bypass;
  logic victim_found;
  logic held_by_backinv;
  logic [WAY_W-1:0] victim_way;
  logic victim_valid;
  logic victim_dirty;
  logic learned_dead;
  logic sram_region;

  // A write hit in MRAM looks for its swap partner by victim choice in the SRAM region, and a
  // demotion commit for its way in the MRAM region only.
  logic migrate_pass;
  logic demote_pass;
  logic partner_choice;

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
      .core           (pass.core),
      .static_mram    (static_mram),
      .force_sram     (move_to_sram || partner_choice),
      .mram_only      (demote_pass),
      .cfg            (cfg),
      .over_threshold (over_threshold),
      .pair_off       (pair_off),
      .decision       (decision),
      .bypass_count   (bypass_count),
      .state          (state),
      .age            (age),
      .way_valid      (way_valid),
      .way_held       (way_held | way_busy),
      .way_backinv    (way_backinv),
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
  logic [BACKINV_W-1:0] bi_index;
  logic bi_free_found;
  logic [MSHR_W-1:0] mshr_index;
  logic mshr_free_found;
  logic [MSHR_W-1:0] match_index;
  logic [REPLAY_W-1:0] replay_block;
  logic replay_blocked;
  logic [BACKINV_W-1:0] backinv_index;
  mshr_t match_entry;
  mshr_t current;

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

  // COMPLETIONS
  logic c_ok;
  way_state_t [NUM_WAYS-1:0] c_state;
  logic [NUM_WAYS-1:0][WAY_W-1:0] c_age;
  logic c_fill;
  logic [SF_WAYS-1:0] c_sf_valid;
  logic [SF_WAYS-1:0] c_sf_exclusive;
  logic [SF_WAYS-1:0][NUM_CORES-1:0] c_sf_presence;
  mshr_cmd_t c_mshr_cmd;
  logic c_evict_valid;
  data_source_e c_evict_source;
  logic c_backinv_done;
  egress_alloc_t [NUM_CORES-1:0] c_reply;
  logic c_sram_valid;
  logic c_sram_write;
  logic [1:0] c_sram_way;
  logic c_mram_read;
  logic c_mram_write;
  logic c_mram_full;
  logic [MRAM_WAY_W-1:0] c_mram_way;
  logic [MRAM_TAG_W-1:0] c_mram_tag;
  logic c_write_hit;

  bt_bank_complete u_complete (
      .pass            (pass),
      .current         (current),
      .amo_old         (amo_old),
      .core_bit        (core_bit),
      .l2_hit          (l2_hit),
      .hit_way         (hit_way),
      .hit_mram        (hit_mram),
      .state           (row_state),
      .age             (age),
      .sf_hit          (sf_hit),
      .sf_hit_way      (sf_hit_way),
      .sf_valid        (sf_valid),
      .sf_exclusive    (sf_exclusive),
      .sf_presence     (sf_presence),
      .presence        (presence),
      .exclusive       (exclusive),
      .backinv_last    (backinv[pass.index[BACKINV_W-1:0]].pending == core_bit),
      .backinv_clean   (backinv[pass.index[BACKINV_W-1:0]].clean),
      .evict_spare     (evict_spare),
      .evict_next_index(evict_next_index),
      .next_write_seq  (next_write_seq),
      .egress_next_slot(egress_next_slot),
      .ok              (c_ok),
      .new_state       (c_state),
      .new_age         (c_age),
      .fill            (c_fill),
      .new_sf_valid    (c_sf_valid),
      .new_sf_exclusive(c_sf_exclusive),
      .new_sf_presence (c_sf_presence),
      .mshr_cmd        (c_mshr_cmd),
      .evict_valid     (c_evict_valid),
      .evict_source    (c_evict_source),
      .backinv_done    (c_backinv_done),
      .reply           (c_reply),
      .sram_valid      (c_sram_valid),
      .sram_write      (c_sram_write),
      .sram_way        (c_sram_way),
      .mram_read       (c_mram_read),
      .mram_write      (c_mram_write),
      .mram_full       (c_mram_full),
      .mram_way        (c_mram_way),
      .mram_tag        (c_mram_tag),
      .write_hit       (c_write_hit)
  );

  // REQUESTS
  logic r_ok;
  blocker_t r_blocker;
  way_state_t [NUM_WAYS-1:0] r_state;
  logic [NUM_WAYS-1:0][WAY_W-1:0] r_age;
  logic [SF_WAYS-1:0] r_sf_valid;
  logic [SF_WAYS-1:0] r_sf_exclusive;
  logic [SF_WAYS-1:0][NUM_CORES-1:0] r_sf_presence;
  logic [SF_WAYS-1:0][SF_TAG_W-1:0] r_sf_tag;
  mshr_cmd_t r_mshr_cmd;
  evict_alloc_t r_evict_alloc;
  logic r_backinv_alloc;
  logic [LINE_ADDR_W-1:0] r_backinv_line;
  logic [NUM_CORES-1:0] r_backinv_pending;
  egress_alloc_t [NUM_CORES-1:0] r_reply;
  logic [NUM_CORES-1:0] r_snoop_mask;
  snp_op_e r_snoop_op;
  logic [NUM_CORES-1:0] r_bi_mask;
  logic r_sram_valid;
  logic r_sram_write;
  logic [1:0] r_sram_way;
  logic r_mram_read;
  logic r_mram_write;
  logic [MRAM_WAY_W-1:0] r_mram_way;
  logic [MRAM_TAG_W-1:0] r_mram_tag;
  logic [1:0] r_event_push;
  place_event_t [1:0] r_event_data;
  logic r_bypass_tick;
  bank_events_t r_events;
  logic r_drop;
  logic r_demote;
  logic demote_ok;
  logic [MRAM_WAYS-1:0] mram_usable;

  // A demotion must be taken by the engine, so it needs a free buffer, none for this set, room
  // in the write queue and an MRAM way that the core may use.
  always_comb begin
    for (int w = 0; w < MRAM_WAYS; w++) begin
      mram_usable[w] = cfg.mram_way_mask[pass.core][w] && !state[SRAM_WAYS+w].retired;
    end
    demote_ok = migrate_room && migrate_set == '0 && !over_threshold && mram_usable != '0;
  end

  bt_bank_request #(
      .BANK(BANK),
      .SETS(SETS)
  ) u_request (
      .pass                 (pass),
      .match_entry          (match_entry),
      .core_bit             (core_bit),
      .line_sf_tag          (line_sf_tag),
      .request_sig          (request_sig),
      .l2_hit               (l2_hit),
      .hit_way              (hit_way),
      .hit_state            (hit_state),
      .hit_mram             (hit_mram),
      .tag                  (tag),
      .sig                  (sig),
      .state                (row_state),
      .age                  (age),
      .sf_valid             (sf_valid),
      .sf_exclusive         (sf_exclusive),
      .sf_presence          (sf_presence),
      .sf_tag               (sf_tag),
      .sf_hit               (sf_hit),
      .sf_hit_way           (sf_hit_way),
      .sf_free_found        (sf_free_found),
      .sf_free_way          (sf_free_way),
      .sf_victim_found      (sf_victim_found),
      .sf_victim_way        (sf_victim_way),
      .presence             (presence),
      .exclusive            (exclusive),
      .others               (others),
      .listed               (listed),
      .bypass               (bypass),
      .move_to_sram         (move_to_sram),
      .sram_region          (sram_region),
      .victim_found         (victim_found),
      .held_by_backinv      (held_by_backinv),
      .victim_way           (victim_way),
      .victim_valid         (victim_valid),
      .victim_dirty         (victim_dirty),
      .learned_dead         (learned_dead),
      .mshr_match           (mshr_match),
      .match_index          (match_index),
      .write_match          (write_match),
      .write_match_seq      (write_match_seq),
      .backinv_match        (backinv_match),
      .backinv_index        (backinv_index),
      .replay_blocked       (replay_blocked),
      .replay_block         (replay_block),
      .migrate_line         (migrate_line != '0),
      .migrate_buffer       (!migrate_line[0]),
      .migrate_data         (migrate_data),
      .demote_ok            (demote_ok),
      .mshr_free_found      (mshr_free_found),
      .mshr_index           (mshr_index),
      .bi_free_found        (bi_free_found),
      .evict_spare          (evict_spare),
      .evict_next_index     (evict_next_index),
      .next_write_seq       (next_write_seq),
      .egress_next_slot_core(egress_next_slot[pass.core]),
      .ok                   (r_ok),
      .blocker              (r_blocker),
      .new_state            (r_state),
      .new_age              (r_age),
      .new_sf_valid         (r_sf_valid),
      .new_sf_exclusive     (r_sf_exclusive),
      .new_sf_presence      (r_sf_presence),
      .new_sf_tag           (r_sf_tag),
      .mshr_cmd             (r_mshr_cmd),
      .evict_alloc          (r_evict_alloc),
      .backinv_alloc        (r_backinv_alloc),
      .backinv_alloc_line   (r_backinv_line),
      .backinv_alloc_pending(r_backinv_pending),
      .reply                (r_reply),
      .snoop_mask           (r_snoop_mask),
      .snoop_op             (r_snoop_op),
      .bi_mask              (r_bi_mask),
      .sram_valid           (r_sram_valid),
      .sram_write           (r_sram_write),
      .sram_way             (r_sram_way),
      .mram_read            (r_mram_read),
      .mram_write           (r_mram_write),
      .mram_way             (r_mram_way),
      .mram_tag             (r_mram_tag),
      .event_push           (r_event_push),
      .event_data           (r_event_data),
      .bypass_tick          (r_bypass_tick),
      .events               (r_events),
      .drop                 (r_drop),
      .demote               (r_demote)
  );

  // POWER AND MAINTENANCE PASSES
  logic s_ok;
  way_state_t [NUM_WAYS-1:0] s_state;
  logic [NUM_WAYS-1:0] s_tag_write;
  logic [NUM_WAYS-1:0][TAG_W-1:0] s_tag;
  logic [NUM_WAYS-1:0][SIG_INDEX_W-1:0] s_sig;
  evict_alloc_t s_evict_alloc;
  logic s_sram_valid;
  logic [1:0] s_sram_way;
  logic s_mram_read;
  logic [MRAM_WAY_W-1:0] s_mram_way;
  logic [MRAM_TAG_W-1:0] s_mram_tag;
  logic s_event_push;
  place_event_t s_event_data;
  logic s_backinv_alloc;
  logic s_backinv_clean;
  logic [NUM_CORES-1:0] s_bi_mask;
  logic s_sf_drop;

  bt_bank_step #(
      .BANK(BANK),
      .SETS(SETS)
  ) u_step (
      .pass            (pass),
      .tag             (tag),
      .sig             (sig),
      .state           (row_state),
      .way_valid       (way_valid),
      .line_busy       (step_busy),
      .l2_hit          (l2_hit),
      .hit_way         (hit_way),
      .sf_hit          (sf_hit),
      .presence        (presence),
      .exclusive       (exclusive),
      .bi_free_found   (bi_free_found),
      .evict_next_index(evict_next_index),
      .ok              (s_ok),
      .new_state       (s_state),
      .tag_write       (s_tag_write),
      .new_tag         (s_tag),
      .new_sig         (s_sig),
      .evict_alloc     (s_evict_alloc),
      .sram_valid      (s_sram_valid),
      .sram_way        (s_sram_way),
      .mram_read       (s_mram_read),
      .mram_way        (s_mram_way),
      .mram_tag        (s_mram_tag),
      .event_push      (s_event_push),
      .event_data      (s_event_data),
      .backinv_alloc   (s_backinv_alloc),
      .backinv_clean   (s_backinv_clean),
      .bi_mask         (s_bi_mask),
      .sf_drop         (s_sf_drop),
      .rsp_valid       (tag_rsp_valid),
      .rsp_tag         (tag_rsp_tag),
      .rsp_line_valid  (tag_rsp_line_valid),
      .rsp_dirty       (tag_rsp_dirty),
      .rsp_poison      (tag_rsp_poison),
      .rsp_retired     (tag_rsp_retired)
  );

  // MIGRATION STEPS
  logic m_ok;
  result_e m_result;
  way_state_t [NUM_WAYS-1:0] m_state;
  logic [NUM_WAYS-1:0][WAY_W-1:0] m_age;
  logic [NUM_WAYS-1:0] m_tag_write;
  logic [NUM_WAYS-1:0][TAG_W-1:0] m_tag;
  logic [NUM_WAYS-1:0][SIG_INDEX_W-1:0] m_sig;
  evict_alloc_t m_evict_alloc;
  logic m_sram_valid;
  logic m_sram_write;
  logic [1:0] m_sram_way;
  logic m_mram_read;
  logic m_mram_write;
  logic [MRAM_WAY_W-1:0] m_mram_way;
  logic [MRAM_TAG_W-1:0] m_mram_tag;
  logic m_event_push;
  place_event_t m_event_data;
  logic m_cold_write;

  bt_bank_migration #(
      .BANK(BANK),
      .SETS(SETS)
  ) u_migration (
      .pass            (pass),
      .cfg             (cfg),
      .pair_off        (pair_off),
      .tag             (tag),
      .sig             (sig),
      .state           (row_state),
      .age             (age),
      .way_valid       (way_valid),
      .way_held        (way_held),
      .way_backinv     (way_backinv),
      .line_held       (mshr_match != '0 || backinv_match != '0 || write_match),
      .no_mram_way     (bypass),
      .victim_found    (victim_found),
      .victim_way      (victim_way),
      .victim_valid    (victim_valid),
      .victim_dirty    (victim_dirty),
      .sf_hit          (sf_hit),
      .exclusive       (exclusive),
      .presence        (presence),
      .evict_next_index(evict_next_index),
      .ok              (m_ok),
      .result          (m_result),
      .new_state       (m_state),
      .new_age         (m_age),
      .tag_write       (m_tag_write),
      .new_tag         (m_tag),
      .new_sig         (m_sig),
      .evict_alloc     (m_evict_alloc),
      .sram_valid      (m_sram_valid),
      .sram_write      (m_sram_write),
      .sram_way        (m_sram_way),
      .mram_read       (m_mram_read),
      .mram_write      (m_mram_write),
      .mram_way        (m_mram_way),
      .mram_tag        (m_mram_tag),
      .event_push      (m_event_push),
      .event_data      (m_event_data),
      .cold_write      (m_cold_write)
  );

  // DECISION
  logic ok;
  logic drop;
  logic [NUM_CORES-1:0] snoop_mask;
  snp_op_e snoop_op;
  logic [SNP_SLOT_W-1:0] snoop_slot;
  egress_alloc_t [NUM_CORES-1:0] reply;
  logic [NUM_CORES-1:0] bi_mask;
  logic [1:0] write_count;
  logic [MSHRS-1:0] own_mshr;

  assign own_mshr = pass.source == SOURCE_MSHR ? MSHRS'(1) << pass.index[MSHR_W-1:0] : '0;

  always_comb begin
    // defaults: rewrite the row as read, corrected
    commit = 1'b1;
    wait_replay = 1'b0;
    blocker = '0;
    new_state = row_state;
    new_age = age;
    tag_write = tag_corrected | tag_uncorrectable;
    new_tag = tag;
    new_sig = sig;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (tag_uncorrectable[w]) begin
        new_tag[w] = '0;
        new_sig[w] = '0;
      end
    end
    new_sf_valid = sf_valid;
    new_sf_exclusive = sf_exclusive;
    new_sf_presence = sf_presence;
    new_sf_tag = sf_tag;
    mshr_cmd = '0;
    evict_alloc = '0;
    evict_alloc.line = pass.line;
    evict_alloc.poison = pass.poison;
    backinv_alloc = 1'b0;
    backinv_alloc_index = bi_index;
    backinv_alloc_line = '0;
    backinv_alloc_pending = '0;
    backinv_alloc_clean = 1'b0;
    backinv_done = 1'b0;
    reply = '0;
    snoop_mask = '0;
    snoop_op = SNP_INVALID;
    snoop_slot = '0;
    bi_mask = '0;
    sram_valid = 1'b0;
    sram_write = 1'b0;
    sram_way = hit_way[1:0];
    mram_read = 1'b0;
    mram_write = 1'b0;
    mram_full = 1'b0;
    mram_way = MRAM_WAY_W'(hit_way - WAY_W'(SRAM_WAYS));
    mram_tag = tag_egress(pass.core, egress_next_slot[pass.core]);
    event_push = '0;
    event_data = '0;
    bypass_tick = 1'b0;
    events = '0;
    events.tag_read = pass.valid;
    ok = 1'b1;

    if (pass.valid) begin
      case (pass.source)
        SOURCE_SNOOP_RSP, SOURCE_MSHR: begin
          ok = c_ok;
          new_state = c_state;
          new_age = c_age;
          if (c_fill) begin
            tag_write[current.way] = 1'b1;
            new_tag[current.way]   = line_tag;
            new_sig[current.way]   = current.sig;
          end
          new_sf_valid = c_sf_valid;
          new_sf_exclusive = c_sf_exclusive;
          new_sf_presence = c_sf_presence;
          mshr_cmd = c_mshr_cmd;
          evict_alloc.valid = c_evict_valid;
          evict_alloc.source = c_evict_source;
          backinv_done = c_backinv_done;
          reply = c_reply;
          sram_valid = c_sram_valid;
          sram_write = c_sram_write;
          sram_way = c_sram_way;
          mram_read = c_mram_read;
          mram_write = c_mram_write;
          mram_full = c_mram_full;
          mram_way = c_mram_way;
          mram_tag = c_mram_tag;
          events.write_hit_sram = c_write_hit && !hit_mram;
          events.write_hit_mram = c_write_hit && hit_mram;
        end

        // RETIREMENT
        // The way leaves use, and a dirty line goes to memory with the queue entry's data.
        SOURCE_RETIRE: begin
          if (way_held[pass_way]) begin
            ok = 1'b0;
          end
          new_state[pass_way] = '0;
          new_state[pass_way].retired = 1'b1;
          tag_write[pass_way] = 1'b1;
          new_tag[pass_way] = '0;
          new_sig[pass_way] = '0;
          if (way_valid[pass_way] && state[pass_way].dirty) begin
            evict_alloc.valid  = 1'b1;
            evict_alloc.source = DATA_NONE;
            evict_alloc.line   = line_of({tag[pass_way], pass.line[2+:SET_W]}, BANK_W'(BANK));
            evict_alloc.poison = state[pass_way].poison;
          end
        end

        // REFETCH
        // A clean line whose data was uncorrectable is dropped, unless a write has replaced it.
        SOURCE_REFETCH: begin
          if (l2_hit && !hit_state.dirty) begin
            new_state[hit_way] = '0;
            new_state[hit_way].retired = hit_state.retired;
          end
        end

        // SCRUB
        // The line is read into an MSHR, which holds it until the completion rewrites, poisons
        // or drops it. A scrub without a line, a free MSHR or room to read skips it.
        SOURCE_SCRUB: begin
          if (scrub_found && !step_busy && mshr_free_found) begin
            mshr_cmd.cmd = MSHR_CMD_ALLOC;
            mshr_cmd.index = mshr_index;
            mshr_cmd.entry.valid = 1'b1;
            mshr_cmd.entry.opcode = REQ_EVICT;
            mshr_cmd.entry.line = line_of({tag[scrub_way], pass.line[2+:SET_W]}, BANK_W'(BANK));
            mshr_cmd.entry.hold_way = 1'b1;
            mshr_cmd.entry.way = scrub_way;
            mshr_cmd.entry.scrub = 1'b1;
            if (scrub_way >= WAY_W'(SRAM_WAYS)) begin
              mshr_cmd.entry.phase = MSHR_FETCH;
              mram_read = 1'b1;
              mram_way = MRAM_WAY_W'(scrub_way - WAY_W'(SRAM_WAYS));
              mram_tag = tag_mshr(mshr_index);
            end else begin
              mshr_cmd.entry.phase = MSHR_READY;
              mshr_cmd.load_sram = 1'b1;
              sram_valid = 1'b1;
              sram_way = scrub_way[1:0];
            end
          end
        end

        SOURCE_MIGRATE: begin
          ok = m_ok;
          new_state = m_state;
          new_age = m_age;
          tag_write = m_tag_write | tag_write;
          for (int w = 0; w < NUM_WAYS; w++) begin
            if (m_tag_write[w]) begin
              new_tag[w] = m_tag[w];
              new_sig[w] = m_sig[w];
            end
          end
          evict_alloc = m_evict_alloc;
          sram_valid = m_sram_valid;
          sram_write = m_sram_write;
          sram_way = m_sram_way;
          mram_read = m_mram_read;
          mram_write = m_mram_write;
          mram_full = 1'b1;
          mram_way = m_mram_way;
          mram_tag = m_mram_tag;
          event_push[1] = m_event_push;
          event_data[1] = m_event_data;
        end

        // Set/way and by-address steps of a set with a migration in flight change nothing and
        // run again, so a flush or a pair drain waits for the migration.
        SOURCE_STEP, SOURCE_TAG: begin
          ok = s_ok && !(pass.source == SOURCE_STEP && migrate_set != '0);
          new_state = s_state;
          tag_write = s_tag_write | tag_write;
          for (int w = 0; w < NUM_WAYS; w++) begin
            if (s_tag_write[w]) begin
              new_tag[w] = s_tag[w];
              new_sig[w] = s_sig[w];
            end
          end
          evict_alloc = s_evict_alloc;
          sram_valid = s_sram_valid;
          sram_way = s_sram_way;
          mram_read = s_mram_read;
          mram_way = s_mram_way;
          mram_tag = s_mram_tag;
          event_push[1] = s_event_push;
          event_data[1] = s_event_data;
          if (s_sf_drop) new_sf_valid[sf_hit_way] = 1'b0;
          backinv_alloc = s_backinv_alloc;
          backinv_alloc_line = pass.line;
          backinv_alloc_pending = s_bi_mask;
          backinv_alloc_clean = s_backinv_clean;
          bi_mask = s_backinv_alloc ? s_bi_mask : '0;
        end

        SOURCE_REPLAY, SOURCE_CORE: begin
          ok = r_ok;
          blocker = r_blocker;
          new_state = r_state;
          new_age = r_age;
          new_sf_valid = r_sf_valid;
          new_sf_exclusive = r_sf_exclusive;
          new_sf_presence = r_sf_presence;
          new_sf_tag = r_sf_tag;
          mshr_cmd = r_mshr_cmd;
          evict_alloc = r_evict_alloc;
          backinv_alloc = r_backinv_alloc;
          backinv_alloc_line = r_backinv_line;
          backinv_alloc_pending = r_backinv_pending;
          reply = r_reply;
          snoop_mask = r_snoop_mask;
          snoop_op = r_snoop_op;
          bi_mask = r_bi_mask;
          sram_valid = r_sram_valid;
          sram_write = r_sram_write;
          sram_way = r_sram_way;
          mram_read = r_mram_read;
          mram_write = r_mram_write;
          mram_way = r_mram_way;
          mram_tag = r_mram_tag;
          event_push = r_event_push;
          event_data = r_event_data;
          bypass_tick = r_bypass_tick;
          events = r_events;
          events.tag_read = pass.valid;
        end

        default: ;
      endcase
    end

    // WRITE COUNTS AND MIGRATION REQUESTS
    // A write hit in MRAM counts, saturating, and past the threshold asks to swap its line with
    // the SRAM partner that victim choice gives. Neither line may be in M or held.
    migrate_req = '0;
    migrate_req.mram_way = hit_way;
    migrate_req.sram_way = victim_way;
    migrate_req.cold_valid = victim_valid;
    migrate_req.cold_line = line_of({tag[victim_way], pass.line[2+:SET_W]}, BANK_W'(BANK));
    migrate_req.cold_sig = sig[victim_way];
    migrate_req.cold_state = row_state[victim_way];
    write_count = hit_state.write_count;
    if (partner_choice && ((pass.source == SOURCE_MSHR && c_write_hit) || r_mram_write)) begin
      if (write_count != 2'd3) write_count = write_count + 2'd1;
      new_state[hit_way].write_count = write_count;
      migrate_req.valid = write_count >= cfg.migrate_threshold && !over_threshold
          && victim_found && victim_way < WAY_W'(SRAM_WAYS)
          && new_state[hit_way].state != MESI_M
          && !(victim_valid && row_state[victim_way].state == MESI_M)
          && migrate_set == '0 && backinv_match == '0 && !write_match
          && (mshr_match & ~own_mshr) == '0;
    end
    if ((pass.source == SOURCE_CORE || pass.source == SOURCE_REPLAY) && r_demote) begin
      migrate_req.valid  = 1'b1;
      migrate_req.demote = 1'b1;
    end
    migrate_result = 2'(m_result);
    cold_write = m_cold_write;

    // SNOOPS
    // Every snoop target needs two free entries, so that a P0 reservation in the same cycle fits.
    snoop_slot = SNP_SLOT_W'(mshr_index);
    for (int c = 0; c < NUM_CORES; c++) begin
      if ((snoop_mask[c] || bi_mask[c]) && !egress_spare[c]) begin
        ok = 1'b0;
      end
    end

    for (int c = 0; c < NUM_CORES; c++) begin
      egress_alloc_t snoop_alloc;
      snoop_alloc = '0;
      if (snoop_mask[c]) begin
        snoop_alloc.valid = 1'b1;
        snoop_alloc.msg   = snoop(snoop_op, snoop_slot, pass.line);
      end else if (bi_mask[c]) begin
        snoop_alloc.valid = 1'b1;
        snoop_alloc.msg = snoop(
          backinv_alloc_clean ? SNP_CLEAN : SNP_INVALID,
          SNP_SLOT_W'(BACKINV_SLOT_BASE) + SNP_SLOT_W'(bi_index),
          backinv_alloc_line
        );
      end
      egress_first[c]  = reply[c].valid ? reply[c] : snoop_alloc;
      egress_second[c] = reply[c].valid ? snoop_alloc : '0;
    end
    events.snoop_sent = 3'($countones(snoop_mask | bi_mask));

    // OUTCOME
    // A request that cannot finish waits in the replay buffer, and any other pass that cannot
    // finish runs again later. Either way nothing of the pass is kept. A prefetch never waits
    // and is dropped instead, so that it holds no replay entry.
    drop = pass.prefetch && (pass.source == SOURCE_CORE || pass.source == SOURCE_REPLAY)
        && (!ok || r_drop);
    if (!ok || drop) begin
      migrate_req.valid = 1'b0;
      commit = drop;
      wait_replay = !drop && (pass.source == SOURCE_CORE || pass.source == SOURCE_REPLAY);
      new_state = state;
      new_age = age;
      tag_write = '0;
      new_tag = tag;
      new_sig = sig;
      new_sf_valid = sf_valid;
      new_sf_exclusive = sf_exclusive;
      new_sf_presence = sf_presence;
      new_sf_tag = sf_tag;
      mshr_cmd = '0;
      evict_alloc.valid = 1'b0;
      backinv_alloc = 1'b0;
      backinv_done = 1'b0;
      egress_first = '0;
      egress_second = '0;
      sram_valid = 1'b0;
      mram_read = 1'b0;
      mram_write = 1'b0;
      event_push = '0;
      bypass_tick = 1'b0;
      events = '0;
      events.tag_read = pass.valid;
    end
    // The tag decoder keeps flagging the last row read, so an empty slot must not rewrite it.
    if (!pass.valid) begin
      migrate_req.valid = 1'b0;
      commit = 1'b0;
      tag_write = '0;
      events.tag_read = 1'b0;
    end
    refetch_ok = commit && l2_hit && !hit_state.dirty && egress_first[pass.core].valid
        && egress_first[pass.core].source != DATA_NONE
        && egress_first[pass.core].msg.rsp_op == RSP_DATA && !egress_first[pass.core].msg.is_snoop;
    events.mem_write = evict_alloc.valid;
    // MRAM writes are counted when the controller finishes them, in bt_bank
    events.tag_write = |tag_write;
    events.ecc_corrected = pass.valid && |tag_corrected;
    events.ecc_uncorrectable = pass.valid && |tag_uncorrectable;
  end

endmodule
