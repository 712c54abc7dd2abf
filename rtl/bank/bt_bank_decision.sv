// P3 decision of a pass and the P4 registers that carry it to the array and table writes.
module bt_bank_decision
  import bt_pkg::*;
  import bt_bank_pkg::*;
#(
    parameter int SETS = 1024,
    localparam int SET_W = $clog2(SETS),
    localparam int TAG_W = LINE_ADDR_W - 2 - SET_W,
    localparam int SF_SET_W = SET_W - 2,
    localparam int SF_TAG_W = LINE_ADDR_W - 2 - SF_SET_W
) (
    input logic clk,
    input logic rst_n,
    input logic [BANK_W-1:0] bank_id,  // constant, tied off in bt_l2

    // P3 pass and its lookups
    input pass_t                                                       pass,
    input bank_cfg_t                                                   cfg,
    input logic                                                        over_threshold,
    input logic               [    SRAM_PAIRS-1:0]                     pair_off,
    input logic               [        WORD_W-1:0]                     amo_old,
    input step_first_t                                                 step_first,
    input logic               [      NUM_WAYS-1:0][         TAG_W-1:0] tag,
    input logic               [      NUM_WAYS-1:0][   SIG_INDEX_W-1:0] sig,
    input logic               [      NUM_WAYS-1:0]                     tag_corrected,
    input logic               [      NUM_WAYS-1:0]                     tag_uncorrectable,
    input way_state_t         [      NUM_WAYS-1:0]                     state,
    input logic               [      NUM_WAYS-1:0][         WAY_W-1:0] age,
    input logic               [      NUM_WAYS-1:0]                     way_match,
    input logic               [      NUM_WAYS-1:0]                     way_held,
    input logic               [      NUM_WAYS-1:0]                     way_backinv,
    input logic               [         WAY_W-1:0]                     match_way,
    input victim_candidates_t                                          candidates,
    input logic                                                        step_busy,
    input logic                                                        scrub_found,
    input logic               [         WAY_W-1:0]                     scrub_way,
    input logic               [       SF_WAYS-1:0]                     sf_valid,
    input logic               [       SF_WAYS-1:0]                     sf_exclusive,
    input logic               [       SF_WAYS-1:0][     NUM_CORES-1:0] sf_presence,
    input logic               [       SF_WAYS-1:0][      SF_TAG_W-1:0] sf_tag,
    input logic                                                        sf_hit,
    input logic               [      SF_WAY_W-1:0]                     sf_hit_way,
    input logic                                                        sf_free_found,
    input logic               [      SF_WAY_W-1:0]                     sf_free_way,
    input logic                                                        sf_victim_found,
    input logic               [      SF_WAY_W-1:0]                     sf_victim_way,
    input place_decision_t                                             decision,
    input logic               [               3:0]                     bypass_count,
    input match_t                                                      match,
    input logic               [REPLAY_ENTRIES-1:0][REPLAY_ENTRIES-1:0] replay_older,
    input logic                                                        migrate_room,

    // tables and resources
    input mshr_t    [          MSHRS-1:0]                    mshr,
    input backinv_t [BACKINV_ENTRIES-1:0]                    backinv,
    input logic     [      NUM_CORES-1:0]                    egress_spare,
    input logic     [      NUM_CORES-1:0][EGRESS_SLOT_W-1:0] egress_next_slot,
    input logic                                              evict_spare,
    input logic     [        EVICT_W-1:0]                    evict_next_index,
    input logic     [    WRITE_SEQ_W-1:0]                    next_write_seq,

    // P4 SRAM access
    output logic       q_sram_valid,
    output logic       q_sram_write,
    output logic [1:0] q_sram_way,

    // P4 MRAM read issue
    output logic                   q_mram_read,
    output logic [ MRAM_TAG_W-1:0] q_mram_tag,
    output logic [LINE_ADDR_W-1:0] q_mram_line,

    // P4 registers
    output logic                                               q_commit,
    output logic                                               q_wait,
    output blocker_t                                           q_blocker,
    output migrate_req_t                                       q_migrate_req,
    output logic          [              1:0]                  q_migrate_result,
    output logic                                               q_cold_write,
    output way_state_t    [     NUM_WAYS-1:0]                  q_state,
    output logic          [     NUM_WAYS-1:0][      WAY_W-1:0] q_age,
    output logic          [     NUM_WAYS-1:0]                  q_tag_write,
    output logic          [     NUM_WAYS-1:0][      TAG_W-1:0] q_tag,
    output logic          [     NUM_WAYS-1:0][SIG_INDEX_W-1:0] q_sig,
    output logic          [      SF_WAYS-1:0]                  q_sf_valid,
    output logic          [      SF_WAYS-1:0]                  q_sf_exclusive,
    output logic          [      SF_WAYS-1:0][  NUM_CORES-1:0] q_sf_presence,
    output logic          [      SF_WAYS-1:0][   SF_TAG_W-1:0] q_sf_tag,
    output mshr_cmd_t                                          q_mshr_cmd,
    output evict_alloc_t                                       q_evict_alloc,
    output logic                                               q_backinv_alloc,
    output logic          [    BACKINV_W-1:0]                  q_backinv_index,
    output logic          [  LINE_ADDR_W-1:0]                  q_backinv_line,
    output logic          [    NUM_CORES-1:0]                  q_backinv_pending,
    output logic                                               q_backinv_clean,
    output logic                                               q_backinv_done,
    output egress_alloc_t [    NUM_CORES-1:0]                  q_egress_first,
    output egress_alloc_t [    NUM_CORES-1:0]                  q_egress_second,
    output logic                                               q_mram_write,
    output logic                                               q_mram_full,
    output logic          [   MRAM_WAY_W-1:0]                  q_mram_way,
    output logic          [              1:0]                  q_event_push,
    output place_event_t  [              1:0]                  q_event_data,
    output logic                                               q_bypass_tick,
    output bank_events_t                                       q_events,
    output logic                                               q_refetch_ok,
    output logic          [EGRESS_SLOT_W-1:0]                  q_reply_slot,

    // P4 tag-row response
    output logic                            q_tag_rsp_valid,
    output logic [MRAM_WAYS-1:0][TAG_W-1:0] q_tag_rsp_tag,
    output logic [MRAM_WAYS-1:0]            q_tag_rsp_line_valid,
    output logic [MRAM_WAYS-1:0]            q_tag_rsp_dirty,
    output logic [MRAM_WAYS-1:0]            q_tag_rsp_poison,
    output logic [MRAM_WAYS-1:0]            q_tag_rsp_retired
);

  // P3 DECISION
  logic d_commit;
  logic d_wait;
  blocker_t d_blocker;
  migrate_req_t d_migrate_req;
  logic [1:0] d_migrate_result;
  logic d_cold_write;
  way_state_t [NUM_WAYS-1:0] d_state;
  logic [NUM_WAYS-1:0][WAY_W-1:0] d_age;
  logic [NUM_WAYS-1:0] d_tag_write;
  logic [NUM_WAYS-1:0][TAG_W-1:0] d_tag;
  logic [NUM_WAYS-1:0][SIG_INDEX_W-1:0] d_sig;
  logic [SF_WAYS-1:0] d_sf_valid;
  logic [SF_WAYS-1:0] d_sf_exclusive;
  logic [SF_WAYS-1:0][NUM_CORES-1:0] d_sf_presence;
  logic [SF_WAYS-1:0][SF_TAG_W-1:0] d_sf_tag;
  mshr_cmd_t d_mshr_cmd;
  evict_alloc_t d_evict_alloc;
  logic d_backinv_alloc;
  logic [BACKINV_W-1:0] d_backinv_index;
  logic [LINE_ADDR_W-1:0] d_backinv_line;
  logic [NUM_CORES-1:0] d_backinv_pending;
  logic d_backinv_clean;
  logic d_backinv_done;
  egress_alloc_t [NUM_CORES-1:0] d_egress_first;
  egress_alloc_t [NUM_CORES-1:0] d_egress_second;
  logic d_mram_read;
  logic d_sram_valid;
  logic d_sram_write;
  logic [1:0] d_sram_way;
  logic d_mram_write;
  logic d_mram_full;
  logic [MRAM_WAY_W-1:0] d_mram_way;
  logic [MRAM_TAG_W-1:0] d_mram_tag;
  logic [1:0] d_event_push;
  place_event_t [1:0] d_event_data;
  logic d_bypass_tick;
  bank_events_t d_events;

  // Free entries leave out the one that the pass in P4 takes.
  logic [MSHRS-1:0] mshr_free;
  logic [BACKINV_ENTRIES-1:0] backinv_free;
  logic d_refetch_ok;
  logic d_tag_rsp_valid;
  logic [MRAM_WAYS-1:0][TAG_W-1:0] d_tag_rsp_tag;
  logic [MRAM_WAYS-1:0] d_tag_rsp_line_valid;
  logic [MRAM_WAYS-1:0] d_tag_rsp_dirty;
  logic [MRAM_WAYS-1:0] d_tag_rsp_poison;
  logic [MRAM_WAYS-1:0] d_tag_rsp_retired;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) mshr_free[m] = !mshr[m].valid;
    if (q_mshr_cmd.cmd == MSHR_CMD_ALLOC) mshr_free[q_mshr_cmd.index] = 1'b0;
    for (int b = 0; b < BACKINV_ENTRIES; b++) backinv_free[b] = !backinv[b].valid;
    if (q_backinv_alloc) backinv_free[q_backinv_index] = 1'b0;
  end

  bt_bank_decide #(
      .SETS(SETS)
  ) u_decide (
      .bank_id              (bank_id),
      .pass                 (pass),
      .cfg                  (cfg),
      .over_threshold       (over_threshold),
      .pair_off             (pair_off),
      .amo_old              (amo_old),
      .step_first           (step_first),
      .tag                  (tag),
      .sig                  (sig),
      .tag_corrected        (tag_corrected),
      .tag_uncorrectable    (tag_uncorrectable),
      .state                (state),
      .age                  (age),
      .way_match            (way_match),
      .way_held             (way_held),
      .way_backinv          (way_backinv),
      .match_way            (match_way),
      .candidates           (candidates),
      .step_busy            (step_busy),
      .scrub_found          (scrub_found),
      .scrub_way            (scrub_way),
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
      .decision             (decision),
      .bypass_count         (bypass_count),
      .mshr_match           (match.mshr),
      .write_match          (match.write),
      .write_match_seq      (match.write_seq),
      .backinv_match        (match.backinv),
      .replay_match         (match.replay),
      .replay_older         (replay_older),
      .migrate_line         (match.migrate_line),
      .migrate_set          (match.migrate_set),
      .migrate_data         (match.migrate_data),
      .migrate_sig          (match.migrate_sig),
      .migrate_room         (migrate_room),
      .mshr                 (mshr),
      .mshr_free            (mshr_free),
      .backinv              (backinv),
      .backinv_free         (backinv_free),
      .egress_spare         (egress_spare),
      .egress_next_slot     (egress_next_slot),
      .evict_spare          (evict_spare),
      .evict_next_index     (evict_next_index),
      .next_write_seq       (next_write_seq),
      .commit               (d_commit),
      .wait_replay          (d_wait),
      .blocker              (d_blocker),
      .migrate_req          (d_migrate_req),
      .migrate_result       (d_migrate_result),
      .cold_write           (d_cold_write),
      .new_state            (d_state),
      .new_age              (d_age),
      .tag_write            (d_tag_write),
      .new_tag              (d_tag),
      .new_sig              (d_sig),
      .new_sf_valid         (d_sf_valid),
      .new_sf_exclusive     (d_sf_exclusive),
      .new_sf_presence      (d_sf_presence),
      .new_sf_tag           (d_sf_tag),
      .mshr_cmd             (d_mshr_cmd),
      .evict_alloc          (d_evict_alloc),
      .backinv_alloc        (d_backinv_alloc),
      .backinv_alloc_index  (d_backinv_index),
      .backinv_alloc_line   (d_backinv_line),
      .backinv_alloc_pending(d_backinv_pending),
      .backinv_alloc_clean  (d_backinv_clean),
      .backinv_done         (d_backinv_done),
      .egress_first         (d_egress_first),
      .egress_second        (d_egress_second),
      .sram_valid           (d_sram_valid),
      .sram_write           (d_sram_write),
      .sram_way             (d_sram_way),
      .mram_read            (d_mram_read),
      .mram_write           (d_mram_write),
      .mram_full            (d_mram_full),
      .mram_way             (d_mram_way),
      .mram_tag             (d_mram_tag),
      .event_push           (d_event_push),
      .event_data           (d_event_data),
      .bypass_tick          (d_bypass_tick),
      .events               (d_events),
      .refetch_ok           (d_refetch_ok),
      .tag_rsp_valid        (d_tag_rsp_valid),
      .tag_rsp_tag          (d_tag_rsp_tag),
      .tag_rsp_line_valid   (d_tag_rsp_line_valid),
      .tag_rsp_dirty        (d_tag_rsp_dirty),
      .tag_rsp_poison       (d_tag_rsp_poison),
      .tag_rsp_retired      (d_tag_rsp_retired)
  );

  // P4 REGISTERS
  // The MRAM read and the SRAM data access leave from P4 registers, which keeps the P3 decision
  // off the read queue and the data RAM pins. The SRAM line is then used in P5. Its line for the error log is built in P4 from the
  // registered tag, so the bank fold stays off P3.
  logic [TAG_W-1:0] q_mram_row_tag;
  logic [SET_W-1:0] q_mram_set;

  assign q_mram_line = line_of({q_mram_row_tag, q_mram_set}, bank_id);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_commit <= 1'b0;
      q_wait <= 1'b0;
      q_tag_write <= '0;
      q_mshr_cmd <= '0;
      q_evict_alloc <= '0;
      q_backinv_alloc <= 1'b0;
      q_backinv_done <= 1'b0;
      q_egress_first <= '0;
      q_egress_second <= '0;
      q_mram_read <= 1'b0;
      q_sram_valid <= 1'b0;
      q_mram_write <= 1'b0;
      q_event_push <= '0;
      q_bypass_tick <= 1'b0;
      q_events <= '0;
      q_refetch_ok <= 1'b0;
      q_tag_rsp_valid <= 1'b0;
      q_migrate_req <= '0;
      q_cold_write <= 1'b0;
    end else begin
      q_commit <= d_commit;
      q_wait <= d_wait;
      q_tag_write <= d_tag_write;
      q_mshr_cmd <= d_mshr_cmd;
      q_evict_alloc <= d_evict_alloc;
      q_backinv_alloc <= d_backinv_alloc;
      q_backinv_done <= d_backinv_done;
      q_egress_first <= d_egress_first;
      q_egress_second <= d_egress_second;
      q_mram_read <= d_mram_read;
      q_sram_valid <= d_sram_valid;
      q_mram_write <= d_mram_write;
      q_event_push <= d_event_push;
      q_bypass_tick <= d_bypass_tick;
      q_events <= d_events;
      q_refetch_ok <= d_refetch_ok;
      q_tag_rsp_valid <= d_tag_rsp_valid;
      q_migrate_req <= d_migrate_req;
      q_cold_write <= d_cold_write;
    end
  end

  always_ff @(posedge clk) begin
    q_blocker <= d_blocker;
    q_migrate_result <= d_migrate_result;
    q_state <= d_state;
    q_age <= d_age;
    q_tag <= d_tag;
    q_sig <= d_sig;
    q_sf_valid <= d_sf_valid;
    q_sf_exclusive <= d_sf_exclusive;
    q_sf_presence <= d_sf_presence;
    q_sf_tag <= d_sf_tag;
    q_backinv_index <= d_backinv_index;
    q_backinv_line <= d_backinv_line;
    q_backinv_pending <= d_backinv_pending;
    q_backinv_clean <= d_backinv_clean;
    q_mram_full <= d_mram_full;
    q_sram_write <= d_sram_write;
    q_sram_way <= d_sram_way;
    q_mram_way <= d_mram_way;
    q_mram_tag <= d_mram_tag;
    q_mram_row_tag <= tag[SRAM_WAYS+int'(d_mram_way)];
    q_mram_set <= pass.line[2+:SET_W];
    q_event_data <= d_event_data;
    q_reply_slot <= egress_next_slot[pass.core];
    q_tag_rsp_tag <= d_tag_rsp_tag;
    q_tag_rsp_line_valid <= d_tag_rsp_line_valid;
    q_tag_rsp_dirty <= d_tag_rsp_dirty;
    q_tag_rsp_poison <= d_tag_rsp_poison;
    q_tag_rsp_retired <= d_tag_rsp_retired;
  end

endmodule
