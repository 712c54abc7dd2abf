// P3 decision of one pass: lookup, hazards, request flows, snoops and the pass outcome.
module bt_bank_decide
  import bt_pkg::*;
  import bt_bank_pkg::*;
#(
    parameter int SETS = 1024,
    localparam int SET_W = $clog2(SETS),
    localparam int TAG_W = LINE_ADDR_W - 2 - SET_W,
    localparam int SF_SET_W = SET_W - 2,
    localparam int SF_TAG_W = LINE_ADDR_W - 2 - SF_SET_W
) (
    input logic [BANK_W-1:0] bank_id,  // constant, tied off in bt_l2
    // Records arrive whole, and each flow reads only its own fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input pass_t                      pass,
    input bank_cfg_t                  cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       over_threshold,
    input logic      [    WORD_W-1:0] amo_old,         // atomic old value from the P2 ALU
    input step_first_t                step_first,      // ways of set/way steps refused eight times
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
    input logic       [NUM_WAYS-1:0]                  way_backinv,
    input logic       [   WAY_W-1:0]                  match_way,
    input victim_candidates_t                         candidates,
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
    input logic [    SIG_INDEX_W-1:0]                     migrate_sig,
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

  // LOOKUP
  logic [NUM_WAYS-1:0] way_valid;
  way_state_t [NUM_WAYS-1:0] row_state;  // as read, with uncorrectable ways dropped
  logic l2_hit;
  logic [WAY_W-1:0] hit_way;
  way_state_t hit_state;
  logic hit_mram;
  logic [NUM_CORES-1:0] presence;
  logic exclusive;
  logic [NUM_CORES-1:0] others;
  logic listed;
  logic partner_choice;
  logic move_to_sram;
  logic bypass;
  logic victim_found;
  logic held_by_backinv;
  logic [WAY_W-1:0] victim_way;
  logic victim_valid;
  logic victim_dirty;
  logic learned_dead;
  logic sram_region;
  logic demote_ok;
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

  bt_bank_lookup u_lookup (
      .pass             (pass),
      .cfg              (cfg),
      .over_threshold   (over_threshold),
      .pair_off         (pair_off),
      .core_bit         (core_bit),
      .state            (state),
      .tag_uncorrectable(tag_uncorrectable),
      .way_match        (way_match),
      .match_way        (match_way),
      .candidates       (candidates),
      .sf_exclusive     (sf_exclusive),
      .sf_presence      (sf_presence),
      .sf_hit           (sf_hit),
      .sf_hit_way       (sf_hit_way),
      .decision         (decision),
      .bypass_count     (bypass_count),
      .mshr_match       (mshr_match),
      .backinv_match    (backinv_match),
      .replay_match     (replay_match),
      .replay_older     (replay_older),
      .migrate_set      (migrate_set),
      .migrate_room     (migrate_room),
      .mshr             (mshr),
      .mshr_free        (mshr_free),
      .backinv_free     (backinv_free),
      .way_valid        (way_valid),
      .row_state        (row_state),
      .l2_hit           (l2_hit),
      .hit_way          (hit_way),
      .hit_state        (hit_state),
      .hit_mram         (hit_mram),
      .presence         (presence),
      .exclusive        (exclusive),
      .others           (others),
      .listed           (listed),
      .partner_choice   (partner_choice),
      .move_to_sram     (move_to_sram),
      .bypass           (bypass),
      .victim_found     (victim_found),
      .held_by_backinv  (held_by_backinv),
      .victim_way       (victim_way),
      .victim_valid     (victim_valid),
      .victim_dirty     (victim_dirty),
      .learned_dead     (learned_dead),
      .sram_region      (sram_region),
      .demote_ok        (demote_ok),
      .bi_index         (bi_index),
      .bi_free_found    (bi_free_found),
      .mshr_index       (mshr_index),
      .mshr_free_found  (mshr_free_found),
      .match_index      (match_index),
      .replay_block     (replay_block),
      .replay_blocked   (replay_blocked),
      .backinv_index    (backinv_index),
      .match_entry      (match_entry),
      .current          (current)
  );

  // FLOWS
  bt_bank_flow_if #(.SETS(SETS)) results ();

  // COMPLETIONS
  bt_bank_complete u_complete (
      .pass            (pass),
      .current         (current),
      .amo_old         (amo_old),
      .core_bit        (core_bit),
      .l2_hit          (l2_hit),
      .hit_way         (hit_way),
      .hit_mram        (hit_mram),
      .sig             (sig),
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
      .scrub_held      (mshr_match != '0 && match_entry.scrub),
      .scrub_index     (match_index),
      .evict_spare     (evict_spare),
      .evict_next_index(evict_next_index),
      .next_write_seq  (next_write_seq),
      .egress_next_slot(egress_next_slot),
      .ok              (results.c_ok),
      .new_state       (results.c_state),
      .new_age         (results.c_age),
      .fill            (results.c_fill),
      .new_sf_valid    (results.c_sf_valid),
      .new_sf_exclusive(results.c_sf_exclusive),
      .new_sf_presence (results.c_sf_presence),
      .mshr_cmd        (results.c_mshr_cmd),
      .evict_valid     (results.c_evict_valid),
      .evict_source    (results.c_evict_source),
      .backinv_done    (results.c_backinv_done),
      .reply           (results.c_reply),
      .sram_valid      (results.c_sram_valid),
      .sram_write      (results.c_sram_write),
      .sram_way        (results.c_sram_way),
      .mram_read       (results.c_mram_read),
      .mram_write      (results.c_mram_write),
      .mram_full       (results.c_mram_full),
      .mram_way        (results.c_mram_way),
      .mram_tag        (results.c_mram_tag),
      .write_hit       (results.c_write_hit),
      .event_push      (results.c_event_push),
      .event_data      (results.c_event_data)
  );

  // REQUESTS
  bt_bank_request #(
      .SETS(SETS)
  ) u_request (
      .bank_id              (bank_id),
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
      .step_first           (step_first),
      .replay_block         (replay_block),
      .migrate_line         (migrate_line != '0),
      .migrate_buffer       (!migrate_line[0]),
      .migrate_data         (migrate_data),
      .migrate_sig          (migrate_sig),
      .demote_ok            (demote_ok),
      .mshr_free_found      (mshr_free_found),
      .mshr_index           (mshr_index),
      .bi_free_found        (bi_free_found),
      .evict_spare          (evict_spare),
      .evict_next_index     (evict_next_index),
      .next_write_seq       (next_write_seq),
      .egress_next_slot_core(egress_next_slot[pass.core]),
      .ok                   (results.r_ok),
      .blocker              (results.r_blocker),
      .new_state            (results.r_state),
      .new_age              (results.r_age),
      .new_sf_valid         (results.r_sf_valid),
      .new_sf_exclusive     (results.r_sf_exclusive),
      .new_sf_presence      (results.r_sf_presence),
      .new_sf_tag           (results.r_sf_tag),
      .mshr_cmd             (results.r_mshr_cmd),
      .evict_alloc          (results.r_evict_alloc),
      .backinv_alloc        (results.r_backinv_alloc),
      .backinv_alloc_line   (results.r_backinv_line),
      .backinv_alloc_pending(results.r_backinv_pending),
      .reply                (results.r_reply),
      .snoop_mask           (results.r_snoop_mask),
      .snoop_op             (results.r_snoop_op),
      .bi_mask              (results.r_bi_mask),
      .sram_valid           (results.r_sram_valid),
      .sram_write           (results.r_sram_write),
      .sram_way             (results.r_sram_way),
      .mram_read            (results.r_mram_read),
      .mram_write           (results.r_mram_write),
      .mram_way             (results.r_mram_way),
      .mram_tag             (results.r_mram_tag),
      .event_push           (results.r_event_push),
      .event_data           (results.r_event_data),
      .bypass_tick          (results.r_bypass_tick),
      .events               (results.r_events),
      .drop                 (results.r_drop),
      .demote               (results.r_demote)
  );

  // POWER AND MAINTENANCE PASSES
  bt_bank_step #(
      .SETS(SETS)
  ) u_step (
      .bank_id         (bank_id),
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
      .ok              (results.s_ok),
      .new_state       (results.s_state),
      .tag_write       (results.s_tag_write),
      .new_tag         (results.s_tag),
      .new_sig         (results.s_sig),
      .evict_alloc     (results.s_evict_alloc),
      .sram_valid      (results.s_sram_valid),
      .sram_way        (results.s_sram_way),
      .mram_read       (results.s_mram_read),
      .mram_way        (results.s_mram_way),
      .mram_tag        (results.s_mram_tag),
      .event_push      (results.s_event_push),
      .event_data      (results.s_event_data),
      .backinv_alloc   (results.s_backinv_alloc),
      .backinv_clean   (results.s_backinv_clean),
      .bi_mask         (results.s_bi_mask),
      .sf_drop         (results.s_sf_drop),
      .rsp_valid       (tag_rsp_valid),
      .rsp_tag         (tag_rsp_tag),
      .rsp_line_valid  (tag_rsp_line_valid),
      .rsp_dirty       (tag_rsp_dirty),
      .rsp_poison      (tag_rsp_poison),
      .rsp_retired     (tag_rsp_retired)
  );

  // MIGRATION STEPS
  bt_bank_migration #(
      .SETS(SETS)
  ) u_migration (
      .bank_id         (bank_id),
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
      .ok              (results.m_ok),
      .result          (results.m_result),
      .new_state       (results.m_state),
      .new_age         (results.m_age),
      .tag_write       (results.m_tag_write),
      .new_tag         (results.m_tag),
      .new_sig         (results.m_sig),
      .evict_alloc     (results.m_evict_alloc),
      .sram_valid      (results.m_sram_valid),
      .sram_write      (results.m_sram_write),
      .sram_way        (results.m_sram_way),
      .mram_read       (results.m_mram_read),
      .mram_write      (results.m_mram_write),
      .mram_way        (results.m_mram_way),
      .mram_tag        (results.m_mram_tag),
      .event_push      (results.m_event_push),
      .event_data      (results.m_event_data),
      .cold_write      (results.m_cold_write)
  );

  // OUTCOME
  bt_bank_outcome #(
      .SETS(SETS)
  ) u_outcome (
      .bank_id              (bank_id),
      .pass                 (pass),
      .cfg                  (cfg),
      .current              (current),
      .hit_state            (hit_state),
      .over_threshold       (over_threshold),
      .line_tag             (line_tag),
      .pass_way             (pass_way),
      .tag                  (tag),
      .sig                  (sig),
      .tag_corrected        (tag_corrected),
      .tag_uncorrectable    (tag_uncorrectable),
      .state                (state),
      .row_state            (row_state),
      .age                  (age),
      .way_valid            (way_valid),
      .way_held             (way_held),
      .l2_hit               (l2_hit),
      .hit_way              (hit_way),
      .hit_mram             (hit_mram),
      .partner_choice       (partner_choice),
      .victim_found         (victim_found),
      .victim_way           (victim_way),
      .victim_valid         (victim_valid),
      .step_busy            (step_busy),
      .scrub_found          (scrub_found),
      .scrub_way            (scrub_way),
      .sf_valid             (sf_valid),
      .sf_exclusive         (sf_exclusive),
      .sf_presence          (sf_presence),
      .sf_tag               (sf_tag),
      .sf_hit_way           (sf_hit_way),
      .mshr_match           (mshr_match),
      .write_match          (write_match),
      .backinv_match        (backinv_match),
      .migrate_set          (migrate_set),
      .mshr_index           (mshr_index),
      .mshr_free_found      (mshr_free_found),
      .bi_index             (bi_index),
      .egress_spare         (egress_spare),
      .egress_next_slot     (egress_next_slot),
      .results              (results),
      .commit               (commit),
      .wait_replay          (wait_replay),
      .blocker              (blocker),
      .migrate_req          (migrate_req),
      .migrate_result       (migrate_result),
      .cold_write           (cold_write),
      .new_state            (new_state),
      .new_age              (new_age),
      .tag_write            (tag_write),
      .new_tag              (new_tag),
      .new_sig              (new_sig),
      .new_sf_valid         (new_sf_valid),
      .new_sf_exclusive     (new_sf_exclusive),
      .new_sf_presence      (new_sf_presence),
      .new_sf_tag           (new_sf_tag),
      .mshr_cmd             (mshr_cmd),
      .evict_alloc          (evict_alloc),
      .backinv_alloc        (backinv_alloc),
      .backinv_alloc_index  (backinv_alloc_index),
      .backinv_alloc_line   (backinv_alloc_line),
      .backinv_alloc_pending(backinv_alloc_pending),
      .backinv_alloc_clean  (backinv_alloc_clean),
      .backinv_done         (backinv_done),
      .egress_first         (egress_first),
      .egress_second        (egress_second),
      .sram_valid           (sram_valid),
      .sram_write           (sram_write),
      .sram_way             (sram_way),
      .mram_read            (mram_read),
      .mram_write           (mram_write),
      .mram_full            (mram_full),
      .mram_way             (mram_way),
      .mram_tag             (mram_tag),
      .event_push           (event_push),
      .event_data           (event_data),
      .bypass_tick          (bypass_tick),
      .events               (events),
      .refetch_ok           (refetch_ok)
  );

endmodule
