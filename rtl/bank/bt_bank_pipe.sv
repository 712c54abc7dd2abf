// P1-P5 of the bank pipeline: stage registers, address matches, set arrays, snoop filter, decision copy and the P3 decision.
module bt_bank_pipe
  import bt_pkg::*;
  import bt_bank_pkg::*;
#(
    parameter int SETS = 1024,
    localparam int SET_W = $clog2(SETS),
    localparam int TAG_W = LINE_ADDR_W - 2 - SET_W,
    localparam int SF_SET_W = SET_W - 2,
    localparam int SF_TAG_W = LINE_ADDR_W - 2 - SF_SET_W,
    localparam int WALK = (SETS > PLACE_ENTRIES) ? SETS : PLACE_ENTRIES,
    localparam int WALK_W = $clog2(WALK + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [BANK_W-1:0] bank_id,  // constant, tied off in bt_l2

    // initialization walk
    input logic              walking,
    input logic [WALK_W-1:0] walk_index,

    // stages
    input  stage_t                  p0,
    input  logic     [   MSHRS-1:0] mshr_freed,
    input  logic                    evict_freed,
    input  logic                    replay_free_event,
    input  logic     [REPLAY_W-1:0] replay_free_index,
    output release_t                releases,
    output stage_t                  p1,
    output stage_t                  p2,
    output stage_t                  p3,
    output stage_t                  p4,
    output stage_t                  p5,
    output release_t                p4_released,

    // configuration and status
    input bank_cfg_t                  cfg,
    input logic                       over_threshold,
    input logic      [SRAM_PAIRS-1:0] pair_off,

    // tables and resources
    input mshr_t [MSHRS-1:0] mshr,
    input logic [EVICT_ENTRIES-1:0] evict_valid,
    input logic [EVICT_ENTRIES-1:0][LINE_ADDR_W-1:0] evict_line,
    input logic [EVICT_ENTRIES-1:0][WRITE_SEQ_W-1:0] evict_seq,
    input logic [AWR_ENTRIES-1:0] await_valid,
    input logic [AWR_ENTRIES-1:0][LINE_ADDR_W-1:0] await_line,
    input logic [AWR_ENTRIES-1:0][WRITE_SEQ_W-1:0] await_seq,
    input logic [REPLAY_ENTRIES-1:0] replay_valid,
    input logic [REPLAY_ENTRIES-1:0][LINE_ADDR_W-1:0] replay_line,
    input logic [REPLAY_ENTRIES-1:0][REPLAY_ENTRIES-1:0] replay_older,
    input logic [REPLAY_ENTRIES-1:0] replay_step_wait,  // waits behind a power step
    input logic step_offered,  // the power sequencer presents a step
    input logic [NUM_CORES-1:0] egress_spare,
    input logic [NUM_CORES-1:0][EGRESS_SLOT_W-1:0] egress_next_slot,
    input logic evict_spare,
    input logic [EVICT_W-1:0] evict_next_index,
    input logic [WRITE_SEQ_W-1:0] next_write_seq,
    output backinv_t [BACKINV_ENTRIES-1:0] backinv,

    // MRAM read responses
    input logic                         mram_rsp_valid,
    input logic        [MRAM_TAG_W-1:0] mram_rsp_tag,
    input logic        [    LINE_W-1:0] mram_rsp_data,
    input ecc_status_e                  mram_rsp_status,

    // migration engine: steps into P0 and its status
    output logic migrate_valid,
    output migrate_step_t migrate_step,
    output logic [LINE_ADDR_W-1:0] migrate_line,
    output logic [CORE_W-1:0] migrate_core,
    output logic [LINE_W-1:0] migrate_data,
    input logic migrate_take,
    output logic migrate_idle,
    output logic migrate_event,
    output logic [SRAM_WAYS-1:0] migrate_sram_named,
    output logic [MIGRATE_BUFFERS-1:0] migrate_hot_valid,
    output logic [MIGRATE_BUFFERS-1:0] migrate_cold_valid,
    output logic [MIGRATE_BUFFERS-1:0][LINE_ADDR_W-3:0] migrate_cold_key,

    // predictor
    bt_place_if.bank place_if,
    output logic [$clog2(EVENT_FIFO_DEPTH):0] event_free,

    // P4 MRAM read issue, P5 SRAM line and checks
    output logic                  mram_read,
    output logic [MRAM_WAY_W-1:0] mram_read_way,
    output logic [MRAM_TAG_W-1:0] mram_read_tag,
    output logic [    LINE_W-1:0] sram_line,
    output logic                  sram_corrected,
    output logic                  sram_uncorrectable,
    output logic                  row_state_corrected,
    output logic                  row_state_uncorrectable,
    output logic                  sf_corrected,
    output logic                  sf_uncorrectable,

    // P4 MRAM read line for the error log, P4 errors of the row and of the SRAM read
    output logic        [LINE_ADDR_W-1:0] mram_read_line,
    output err_report_t                   row_error,
    output err_report_t                   sram_error,
    output logic                          sram_demand,

    // P4 result of a scrub pass
    output logic             scrub_found,
    output logic [WAY_W-1:0] scrub_way,

    // P4 registers
    output logic q_commit,
    output logic q_wait,
    output blocker_t q_blocker,
    output logic [LINE_W-1:0] q_mram_data,
    output way_state_t [NUM_WAYS-1:0] q_state,
    output logic [NUM_WAYS-1:0] q_tag_write,
    output logic [NUM_WAYS-1:0][TAG_W-1:0] q_tag,
    output logic [SF_WAYS-1:0] q_sf_valid,
    output logic [SF_WAYS-1:0] q_sf_exclusive,
    output logic [SF_WAYS-1:0][NUM_CORES-1:0] q_sf_presence,
    output logic [SF_WAYS-1:0][SF_TAG_W-1:0] q_sf_tag,
    output mshr_cmd_t q_mshr_cmd,
    output evict_alloc_t q_evict_alloc,
    output logic q_backinv_alloc,
    output logic [BACKINV_W-1:0] q_backinv_index,
    output egress_alloc_t [NUM_CORES-1:0] q_egress_first,
    output egress_alloc_t [NUM_CORES-1:0] q_egress_second,
    output logic q_mram_write,
    output logic q_mram_full,
    output logic [MRAM_WAY_W-1:0] q_mram_way,
    output bank_events_t q_events,
    output logic q_refetch_ok,
    output logic [EGRESS_SLOT_W-1:0] q_reply_slot,
    output logic q_tag_rsp_valid,
    output logic [MRAM_WAYS-1:0][TAG_W-1:0] q_tag_rsp_tag,
    output logic [MRAM_WAYS-1:0] q_tag_rsp_line_valid,
    output logic [MRAM_WAYS-1:0] q_tag_rsp_dirty,
    output logic [MRAM_WAYS-1:0] q_tag_rsp_poison,
    output logic [MRAM_WAYS-1:0] q_tag_rsp_retired,
    output logic sram_read,  // data-array access in P4, for the energy estimate
    output logic sram_write
);

  localparam int SF_SETS = SETS / SF_SETS_DIVISOR;

  // Set helpers take the whole line address and keep only the index bits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SF_SET_W-1:0] sf_set_of(input logic [LINE_ADDR_W-1:0] line);
    return line[2+:SF_SET_W];
  endfunction

  function automatic logic [SET_W-1:0] set_of(input logic [LINE_ADDR_W-1:0] line);
    return line[2+:SET_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // RELEASES
  logic [BACKINV_ENTRIES-1:0] backinv_freed;
  logic [MIGRATE_BUFFERS-1:0] migrate_released;
  step_first_t step_first;
  logic step_done;

  // STEP REFUSALS
  // The maintenance sequencer offers each set/way step until the bank takes it, so its
  // refusal count is only cleared by a commit.
  logic maint_set_way;
  logic maint_step_done;

  assign maint_set_way = p4.pass.step_op == MAINT_CLEAN_SET_WAY
      || p4.pass.step_op == MAINT_CLEAN_INV_SET_WAY || p4.pass.step_op == MAINT_INVALIDATE_SET_WAY;

  bt_bank_drain #(
      .SETS(SETS)
  ) u_drain (
      .clk         (clk),
      .rst_n       (rst_n),
      .step_offered(step_offered),
      .pass        (p4.pass),
      .step_pass   (p4.pass.valid && p4.pass.source == SOURCE_STEP && !p4.pass.step_maint),
      .step_commit (q_commit && !q_backinv_alloc),
      .first       (step_first.power),
      .done        (step_done)
  );

  bt_bank_drain #(
      .SETS(SETS)
  ) u_drain_maint (
      .clk         (clk),
      .rst_n       (rst_n),
      .step_offered(1'b1),
      .pass        (p4.pass),
      .step_pass   (p4.pass.valid && p4.pass.source == SOURCE_STEP && p4.pass.step_maint
                    && maint_set_way),
      .step_commit (q_commit && !q_backinv_alloc),
      .first       (step_first.maint),
      .done        (maint_step_done)
  );

  always_comb begin
    releases.mshr = mshr_freed;
    releases.backinv = backinv_freed;
    releases.replay = '0;
    if (replay_free_event) releases.replay[replay_free_index] = 1'b1;
    releases.evict   = evict_freed;
    releases.migrate = migrate_released;
    releases.step    = {maint_step_done, step_done};
  end

  logic p0_go;
  logic [WORD_W-1:0] p3_amo_old;

  assign p0_go = p0.pass.valid;

  // P0 ARRAY READS
  logic [SET_W-1:0] p0_set;
  logic [SIG_INDEX_W-1:0] p0_sig;

  assign p0_set = set_of(p0.pass.line);
  assign p0_sig = {p0.pass.core, p0.pass.pc[7:0] ^ {4'b0, p0.pass.pc[11:8]}};

  // MIGRATION ENGINE
  // The P1 line is looked up in the buffers, whose data goes into a ReadShared pass, and the
  // ways that swaps of the P2 set name are registered for P3.
  logic [MIGRATE_BUFFERS-1:0] lookup_line;
  logic [MIGRATE_BUFFERS-1:0] lookup_set;
  logic lookup_data_valid;
  logic [LINE_W-1:0] lookup_data;
  logic [SIG_INDEX_W-1:0] lookup_sig;
  logic [NUM_WAYS-1:0] busy_ways;
  logic [2*MIGRATE_BUFFERS-1:0] migrate_key_valid;
  logic [2*MIGRATE_BUFFERS-1:0][LINE_ADDR_W-3:0] migrate_key;
  logic migrate_room;
  migrate_req_t q_migrate_req;
  logic [1:0] q_migrate_result;
  logic q_cold_write;
  logic [LINE_W-1:0] cold_data;
  logic p5_commit;
  migrate_req_t p5_migrate_req;
  logic [1:0] p5_migrate_result;
  evict_alloc_t p5_evict_alloc;
  mshr_cmd_t p5_mshr_cmd;
  logic demote_dropped;

  bt_bank_migrate #(
      .SETS(SETS)
  ) u_migrate (
      .clk               (clk),
      .rst_n             (rst_n),
      .bank_id           (bank_id),
      .over_threshold    (over_threshold),
      .mram_rsp_valid    (mram_rsp_valid),
      .mram_rsp_tag      (mram_rsp_tag),
      .mram_rsp_data     (mram_rsp_data),
      .mram_rsp_status   (mram_rsp_status),
      .step_valid        (migrate_valid),
      .step              (migrate_step),
      .step_line         (migrate_line),
      .step_core         (migrate_core),
      .step_data         (migrate_data),
      .step_take         (migrate_take),
      .p1_line           (p1.pass.line),
      .p2_line           (p2.pass.line),
      .lookup_line       (lookup_line),
      .lookup_set        (lookup_set),
      .lookup_data_valid (lookup_data_valid),
      .lookup_data       (lookup_data),
      .lookup_sig        (lookup_sig),
      .busy_ways         (busy_ways),
      .key_valid         (migrate_key_valid),
      .key               (migrate_key),
      .room              (migrate_room),
      .p4_pass           (p4.pass),
      .p4_request        (q_migrate_req),
      .p5_pass           (p5.pass),
      .p5_commit         (p5_commit),
      .p5_request        (p5_migrate_req),
      .p5_result         (p5_migrate_result),
      .sram_line         (sram_line),
      .sram_uncorrectable(sram_uncorrectable),
      .demote_dropped    (demote_dropped),
      .cold_data         (cold_data),
      .freed             (migrate_released),
      .idle              (migrate_idle),
      .migration         (migrate_event),
      .sram_named        (migrate_sram_named),
      .hot_valid         (migrate_hot_valid),
      .cold_valid        (migrate_cold_valid),
      .cold_key          (migrate_cold_key)
  );

  // A swap commit writes its partner line, which the engine holds, into the hot line's way.
  assign q_mram_data = q_cold_write ? cold_data : p4.pass.data;

  // P1 ADDRESS MATCHES
  match_t p1_match;
  match_t p3_match;
  logic [NUM_WAYS-1:0][TAG_W-1:0] lookup_tag;
  logic [NUM_WAYS-1:0] lookup_valid;
  logic [NUM_WAYS-1:0] way_match;
  logic [WAY_W-1:0] match_way;
  victim_candidates_t candidates;
  way_state_t [NUM_WAYS-1:0] lookup_state;
  logic [NUM_WAYS-1:0][WAY_W-1:0] lookup_age;
  logic [NUM_WAYS-1:0] way_held;
  logic [NUM_WAYS-1:0] way_busy;
  logic [NUM_WAYS-1:0] way_backinv;
  logic [SF_WAYS-1:0] sf_held;
  logic step_line_busy;
  logic p3_scrub_found;
  logic [WAY_W-1:0] p3_scrub_way;

  bt_bank_match #(
      .SETS(SETS)
  ) u_match (
      .clk           (clk),
      .bank_id       (bank_id),
      .p1_pass       (p1.pass),
      .p2_pass       (p2.pass),
      .lookup_tag    (lookup_tag),
      .lookup_valid  (lookup_valid),
      .lookup_state  (lookup_state),
      .lookup_age    (lookup_age),
      .cfg           (cfg),
      .mshr          (mshr),
      .evict_valid   (evict_valid),
      .evict_line    (evict_line),
      .evict_seq     (evict_seq),
      .await_valid   (await_valid),
      .await_line    (await_line),
      .await_seq     (await_seq),
      .backinv       (backinv),
      .replay_valid  (replay_valid),
      .replay_line   (replay_line),
      .replay_step_wait(replay_step_wait),
      .migrate_line  (lookup_line),
      .migrate_set   (lookup_set),
      .migrate_data  (lookup_data_valid),
      .migrate_sig   (lookup_sig),
      .migrate_ways  (busy_ways),
      .p1_match      (p1_match),
      .way_match     (way_match),
      .match_way     (match_way),
      .candidates    (candidates),
      .way_held      (way_held),
      .way_busy      (way_busy),
      .way_backinv   (way_backinv),
      .sf_held       (sf_held),
      .step_busy     (step_line_busy),
      .scrub_found   (p3_scrub_found),
      .scrub_way     (p3_scrub_way),
      .p4_scrub_found(scrub_found),
      .p4_scrub_way  (scrub_way)
  );

  // STAGES
  bt_bank_stages u_stages (
      .clk         (clk),
      .rst_n       (rst_n),
      .p0          (p0),
      .p1_match    (p1_match),
      .releases    (releases),
      .migrate_data(lookup_data),
      .p1          (p1),
      .p2          (p2),
      .p3          (p3),
      .p4          (p4),
      .p5          (p5),
      .p3_match    (p3_match),
      .p3_amo_old  (p3_amo_old),
      .p4_released (p4_released)
  );

  // ARRAYS
  logic [NUM_WAYS-1:0][TAG_W-1:0] row_tag;
  logic [NUM_WAYS-1:0][SIG_INDEX_W-1:0] row_sig;
  logic [NUM_WAYS-1:0] row_tag_corrected;
  logic [NUM_WAYS-1:0] row_tag_uncorrectable;
  logic [NUM_WAYS-1:0][15:0] row_tag_syndrome;
  logic [NUM_WAYS-1:0] row_state_way_corrected;
  logic [NUM_WAYS-1:0] row_state_way_uncorrectable;
  logic [NUM_WAYS-1:0][15:0] row_state_syndrome;
  logic [15:0] sram_syndrome;
  way_state_t [NUM_WAYS-1:0] row_state;
  logic [NUM_WAYS-1:0][WAY_W-1:0] row_age;

  logic q_sram_valid;
  logic q_sram_write;
  logic [1:0] q_sram_way;

  assign sram_read  = q_sram_valid && !q_sram_write;
  assign sram_write = q_sram_valid && q_sram_write;

  // P4 registers of the decision, besides the ports
  logic [NUM_WAYS-1:0][WAY_W-1:0] q_age;
  logic [NUM_WAYS-1:0][SIG_INDEX_W-1:0] q_sig;
  logic [LINE_ADDR_W-1:0] q_backinv_line;
  logic [NUM_CORES-1:0] q_backinv_pending;
  logic q_backinv_clean;
  logic q_backinv_done;
  logic [1:0] q_event_push;
  logic q_bypass_tick;
  place_event_t [1:0] q_event_data;


  bt_bank_arrays #(
      .SETS(SETS)
  ) u_arrays (
      .clk                (clk),
      .init_valid         (walking && walk_index < WALK_W'(SETS)),
      .init_set           (walk_index[SET_W-1:0]),
      .read_valid         (p0_go),
      .read_set           (p0_set),
      .lookup_tag         (lookup_tag),
      .lookup_valid       (lookup_valid),
      .lookup_state       (lookup_state),
      .lookup_age         (lookup_age),
      .tag                (row_tag),
      .sig                (row_sig),
      .tag_corrected      (row_tag_corrected),
      .tag_uncorrectable  (row_tag_uncorrectable),
      .tag_syndrome       (row_tag_syndrome),
      .state              (row_state),
      .state_corrected    (row_state_corrected),
      .state_uncorrectable(row_state_uncorrectable),
      .state_way_single   (row_state_way_corrected),
      .state_way_double   (row_state_way_uncorrectable),
      .state_syndrome     (row_state_syndrome),
      .age                (row_age),
      .data_valid         (q_sram_valid),
      .data_write         (q_sram_write),
      .data_way           (q_sram_way),
      .data_set           (set_of(p4.pass.line)),
      .data_in            (p4.pass.data),
      .data_out           (sram_line),
      .data_corrected     (sram_corrected),
      .data_uncorrectable (sram_uncorrectable),
      .data_syndrome      (sram_syndrome),
      .tag_write          (q_tag_write),
      .write_set          (set_of(p4.pass.line)),
      .write_tag          (q_tag),
      .write_sig          (q_sig),
      .state_write        (p4.pass.valid),
      .write_state        (q_state),
      .write_age          (q_age)
  );

  // SNOOP FILTER
  logic [SF_WAYS-1:0] sf_valid;
  logic [SF_WAYS-1:0] sf_exclusive;
  logic [SF_WAYS-1:0][NUM_CORES-1:0] sf_presence;
  logic [SF_WAYS-1:0][SF_TAG_W-1:0] sf_tag;
  logic sf_hit;
  logic [SF_WAY_W-1:0] sf_hit_way;
  logic sf_free_found;
  logic [SF_WAY_W-1:0] sf_free_way;
  logic sf_victim_found;
  logic [SF_WAY_W-1:0] sf_victim_way;
  logic [SF_WAYS-1:0] sf_entry_corrected;
  logic [SF_WAYS-1:0] sf_entry_uncorrectable;
  logic [SF_WAYS-1:0][15:0] sf_entry_syndrome;
  bt_snoopf #(
      .SETS(SETS)
  ) u_snoopf (
      .clk                  (clk),
      .rst_n                (rst_n),
      .init_valid           (walking && walk_index < WALK_W'(SF_SETS)),
      .init_set             (walk_index[SF_SET_W-1:0]),
      .read_valid           (p0_go),
      .read_set             (sf_set_of(p0.pass.line)),
      .lookup_line          (p2.pass.line),
      .held                 (sf_held),
      .migrate_valid        (migrate_key_valid),
      .migrate_key          (migrate_key),
      .entry_valid          (sf_valid),
      .entry_exclusive      (sf_exclusive),
      .entry_presence       (sf_presence),
      .entry_tag            (sf_tag),
      .hit                  (sf_hit),
      .hit_way              (sf_hit_way),
      .free_found           (sf_free_found),
      .free_way             (sf_free_way),
      .victim_found         (sf_victim_found),
      .victim_way           (sf_victim_way),
      .corrected            (sf_corrected),
      .uncorrectable        (sf_uncorrectable),
      .entry_corrected      (sf_entry_corrected),
      .entry_uncorrectable  (sf_entry_uncorrectable),
      .entry_syndrome       (sf_entry_syndrome),
      .write_valid          (p4.pass.valid),
      .write_set            (sf_set_of(p4.pass.line)),
      .write_entry_valid    (q_sf_valid),
      .write_exclusive      (q_sf_exclusive),
      .write_presence       (q_sf_presence),
      .write_tag            (q_sf_tag),
      .backinv_alloc        (q_backinv_alloc),
      .backinv_alloc_index  (q_backinv_index),
      .backinv_alloc_line   (q_backinv_line),
      .backinv_alloc_pending(q_backinv_pending),
      .backinv_alloc_clean  (q_backinv_clean),
      .backinv_done         (q_backinv_done),
      .backinv_done_index   (p4.pass.index[BACKINV_W-1:0]),
      .backinv_done_core    (p4.pass.core),
      .backinv              (backinv),
      .backinv_freed        (backinv_freed)
  );

  // PLACEMENT
  // The line of a dropped demotion leaves the L2 in P5, so its eviction event is sent from there.
  place_decision_t decision;
  logic [3:0] bypass_count;
  place_event_t drop_event;

  always_comb begin
    drop_event = '0;
    drop_event.sig_index = p5_migrate_req.cold_sig;
    drop_event.eviction = 1'b1;
    drop_event.reused = p5_migrate_req.cold_state.reused;
  end

  bt_bank_place u_place (
      .clk         (clk),
      .rst_n       (rst_n),
      .place_if    (place_if),
      .init_valid  (walking && walk_index < WALK_W'(PLACE_ENTRIES)),
      .init_index  (walk_index[SIG_INDEX_W-1:0]),
      .read_valid  (p0_go),
      .read_index  (p0_sig),
      .decision    (decision),
      .drop_push   (demote_dropped),
      .drop_data   (drop_event),
      .event_push  (q_event_push & {2{p4.pass.valid}}),
      .event_data  (q_event_data),
      .free_count  (event_free),
      .bypass_tick (p4.pass.valid && q_bypass_tick),
      .bypass_count(bypass_count)
  );


  // P3 DECISION AND ITS P4 REGISTERS

  bt_bank_decision #(
      .SETS(SETS)
  ) u_decision (
      .clk                 (clk),
      .rst_n               (rst_n),
      .bank_id             (bank_id),
      .pass                (p3.pass),
      .cfg                 (cfg),
      .over_threshold      (over_threshold),
      .pair_off            (pair_off),
      .amo_old             (p3_amo_old),
      .step_first          (step_first),
      .tag                 (row_tag),
      .sig                 (row_sig),
      .tag_corrected       (row_tag_corrected),
      .tag_uncorrectable   (row_tag_uncorrectable),
      .state               (row_state),
      .age                 (row_age),
      .way_match           (way_match),
      .way_held            (way_held),
      .way_backinv         (way_backinv),
      .match_way           (match_way),
      .candidates          (candidates),
      .step_busy           (step_line_busy),
      .scrub_found         (p3_scrub_found),
      .scrub_way           (p3_scrub_way),
      .sf_valid            (sf_valid),
      .sf_exclusive        (sf_exclusive),
      .sf_presence         (sf_presence),
      .sf_tag              (sf_tag),
      .sf_hit              (sf_hit),
      .sf_hit_way          (sf_hit_way),
      .sf_free_found       (sf_free_found),
      .sf_free_way         (sf_free_way),
      .sf_victim_found     (sf_victim_found),
      .sf_victim_way       (sf_victim_way),
      .decision            (decision),
      .bypass_count        (bypass_count),
      .match               (p3_match),
      .replay_older        (replay_older),
      .migrate_room        (migrate_room),
      .mshr                (mshr),
      .backinv             (backinv),
      .egress_spare        (egress_spare),
      .egress_next_slot    (egress_next_slot),
      .evict_spare         (evict_spare),
      .evict_next_index    (evict_next_index),
      .next_write_seq      (next_write_seq),
      .q_sram_valid        (q_sram_valid),
      .q_sram_write        (q_sram_write),
      .q_sram_way          (q_sram_way),
      .q_mram_read         (mram_read),
      .q_mram_tag          (mram_read_tag),
      .q_mram_line         (mram_read_line),
      .q_commit            (q_commit),
      .q_wait              (q_wait),
      .q_blocker           (q_blocker),
      .q_migrate_req       (q_migrate_req),
      .q_migrate_result    (q_migrate_result),
      .q_cold_write        (q_cold_write),
      .q_state             (q_state),
      .q_age               (q_age),
      .q_tag_write         (q_tag_write),
      .q_tag               (q_tag),
      .q_sig               (q_sig),
      .q_sf_valid          (q_sf_valid),
      .q_sf_exclusive      (q_sf_exclusive),
      .q_sf_presence       (q_sf_presence),
      .q_sf_tag            (q_sf_tag),
      .q_mshr_cmd          (q_mshr_cmd),
      .q_evict_alloc       (q_evict_alloc),
      .q_backinv_alloc     (q_backinv_alloc),
      .q_backinv_index     (q_backinv_index),
      .q_backinv_line      (q_backinv_line),
      .q_backinv_pending   (q_backinv_pending),
      .q_backinv_clean     (q_backinv_clean),
      .q_backinv_done      (q_backinv_done),
      .q_egress_first      (q_egress_first),
      .q_egress_second     (q_egress_second),
      .q_mram_write        (q_mram_write),
      .q_mram_full         (q_mram_full),
      .q_mram_way          (q_mram_way),
      .q_event_push        (q_event_push),
      .q_event_data        (q_event_data),
      .q_bypass_tick       (q_bypass_tick),
      .q_events            (q_events),
      .q_refetch_ok        (q_refetch_ok),
      .q_reply_slot        (q_reply_slot),
      .q_tag_rsp_valid     (q_tag_rsp_valid),
      .q_tag_rsp_tag       (q_tag_rsp_tag),
      .q_tag_rsp_line_valid(q_tag_rsp_line_valid),
      .q_tag_rsp_dirty     (q_tag_rsp_dirty),
      .q_tag_rsp_poison    (q_tag_rsp_poison),
      .q_tag_rsp_retired   (q_tag_rsp_retired)
  );

  // The MRAM read and the P4 MRAM write share the way register.
  assign mram_read_way = q_mram_way;

  // P5 REGISTERS
  // The SRAM line of a P4 read is used in P5, together with the part of the decision that
  // takes it.

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p5_commit <= 1'b0;
      p5_migrate_req <= '0;
      p5_evict_alloc <= '0;
      p5_mshr_cmd <= '0;
    end else begin
      p5_commit <= q_commit;
      p5_migrate_req <= q_migrate_req;
      p5_evict_alloc <= q_evict_alloc;
      p5_mshr_cmd <= q_mshr_cmd;
    end
  end

  always_ff @(posedge clk) p5_migrate_result <= q_migrate_result;

  // ERRORS FOR THE LOG
  bt_bank_read_errors #(
      .SETS(SETS)
  ) u_read_errors (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .bank_id                    (bank_id),
      .p3_valid                   (p3.pass.valid),
      .p3_line                    (p3.pass.line),
      .row_tag                    (row_tag),
      .row_tag_corrected          (row_tag_corrected),
      .row_tag_uncorrectable      (row_tag_uncorrectable),
      .row_tag_syndrome           (row_tag_syndrome),
      .row_state_way_corrected    (row_state_way_corrected),
      .row_state_way_uncorrectable(row_state_way_uncorrectable),
      .row_state_syndrome         (row_state_syndrome),
      .sf_tag                     (sf_tag),
      .sf_entry_corrected         (sf_entry_corrected),
      .sf_entry_uncorrectable     (sf_entry_uncorrectable),
      .sf_entry_syndrome          (sf_entry_syndrome),
      .sram_valid                 (q_sram_valid),
      .sram_write                 (q_sram_write),
      .sram_way                   (q_sram_way),
      .sram_corrected             (sram_corrected),
      .sram_uncorrectable         (sram_uncorrectable),
      .sram_syndrome              (sram_syndrome),
      .p5_pass                    (p5.pass),
      .p5_evict_alloc             (p5_evict_alloc),
      .p5_mshr_cmd                (p5_mshr_cmd),
      .p5_migrate_req             (p5_migrate_req),
      .row_error                  (row_error),
      .sram_error                 (sram_error),
      .sram_demand                (sram_demand)
  );

endmodule
