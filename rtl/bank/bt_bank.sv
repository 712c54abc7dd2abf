// One L2 bank: the home node of its lines, with its tag pipeline, buffers and MRAM controller.
module bt_bank
  import bt_pkg::*;
  import bt_bank_pkg::*;
#(
    parameter int SETS = 1024
) (
    input  logic                clk,
    input  logic                clk_free,    // ungated clock, for the scrub interval
    input  logic                rst_n,
    input  logic   [BANK_W-1:0] bank_id,     // tied to the bank's index in bt_l2
           bt_bank_port_if.bank port_if,
           bt_mem_if.bank       mem_if,
           bt_place_if.bank     place_if,
           bt_pwr_if.bank       pwr_if,
           bt_maint_if.bank     maint_if,
    input  bank_cfg_t           cfg,
    output bank_events_t        events,
    output err_report_t         err_report,
    output logic          [1:0] err_lost,    // reports dropped on a full queue
    output logic                scrub_wake   // a scrub pass needs the clock
);

  localparam int SET_W = $clog2(SETS);
  localparam int TAG_W = LINE_ADDR_W - 2 - SET_W;
  localparam int SF_SET_W = SET_W - 2;
  localparam int SF_TAG_W = LINE_ADDR_W - 2 - SF_SET_W;
  localparam int WALK = (SETS > PLACE_ENTRIES) ? SETS : PLACE_ENTRIES;
  localparam int WALK_W = $clog2(WALK + 1);
  localparam int EVENT_SPACE_W = $clog2(EVENT_FIFO_DEPTH) + 1;

  if (SETS < 16 || (1 << SET_W) != SETS) begin : g_sets_error
    $error("bt_bank: SETS must be a power of two and at least 16");
  end

  // Set helpers take the whole line address and keep only the index bits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SF_SET_W-1:0] sf_set_of(input logic [LINE_ADDR_W-1:0] line);
    return line[2+:SF_SET_W];
  endfunction

  function automatic logic [SET_W-1:0] set_of(input logic [LINE_ADDR_W-1:0] line);
    return line[2+:SET_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // READINESS
  logic [WALK_W-1:0] walk_index;
  logic walking;
  logic walk_done;
  logic bank_ready;

  assign port_if.bank_ready = bank_ready;

  // INPUT QUEUES
  logic [NUM_CORES-1:0] head_valid;
  bank_req_t [NUM_CORES-1:0] head;
  logic [NUM_CORES-1:0] head_pop;
  logic srsp_head_valid;
  snp_rsp_t srsp_head;
  logic srsp_pop;

  bt_bank_inq u_inq (
      .clk            (clk),
      .rst_n          (rst_n),
      .bank_ready     (bank_ready),
      .req_valid      (port_if.req_valid),
      .req            (port_if.req),
      .head_valid     (head_valid),
      .head           (head),
      .pop            (head_pop),
      .srsp_valid     (port_if.srsp_valid),
      .srsp_ready     (port_if.srsp_ready),
      .srsp           (port_if.srsp),
      .srsp_head_valid(srsp_head_valid),
      .srsp_head      (srsp_head),
      .srsp_pop       (srsp_pop)
  );

  // STAGE REGISTERS
  stage_t p0;
  stage_t p1;
  stage_t p2;
  stage_t p3;
  stage_t p4;
  stage_t p5;

  // TABLES
  mshr_t [MSHRS-1:0] mshr;
  logic [MSHRS-1:0][LINE_W-1:0] mshr_buffer;
  logic [EVICT_ENTRIES-1:0] evict_valid;
  logic [EVICT_ENTRIES-1:0][LINE_ADDR_W-1:0] evict_line;
  logic [EVICT_ENTRIES-1:0][WRITE_SEQ_W-1:0] evict_seq;
  logic [AWR_ENTRIES-1:0] await_valid;
  logic [AWR_ENTRIES-1:0][LINE_ADDR_W-1:0] await_line;
  logic [AWR_ENTRIES-1:0][WRITE_SEQ_W-1:0] await_seq;
  logic [EVICT_W:0] evict_free_count;
  logic [EVICT_W-1:0] evict_next_index;
  logic [WRITE_SEQ_W-1:0] next_write_seq;
  logic [WRITE_SEQ_W-1:0] write_done_count;
  logic [MSHRS-1:0] mshr_freed;
  logic evict_freed;
  logic demand_read;
  backinv_t [BACKINV_ENTRIES-1:0] backinv;
  logic [REPLAY_ENTRIES-1:0] replay_valid;
  logic [REPLAY_ENTRIES-1:0][LINE_ADDR_W-1:0] replay_line;
  logic [REPLAY_ENTRIES-1:0][REPLAY_ENTRIES-1:0] replay_older;
  logic [REPLAY_ENTRIES-1:0] replay_step_wait;
  logic [REPLAY_W:0] replay_free_count;
  logic replay_free_event;
  logic [REPLAY_W-1:0] replay_free_index;
  logic [NUM_CORES-1:0][EGRESS_SLOT_W:0] egress_free;
  logic [NUM_CORES-1:0][EGRESS_SLOT_W-1:0] egress_next_slot;
  logic [EVENT_SPACE_W-1:0] event_free;
  release_t releases;

  // MRAM CONTROLLER
  bt_mram_if #(
      .SET_W(SET_W),
      .TAG_W(MRAM_TAG_W)
  ) mram_if ();

  logic [MRAM_SUBARRAYS-1:0] mram_event_write;
  logic [MRAM_SUBARRAYS-1:0] mram_event_skip;
  logic [MRAM_SUBARRAYS-1:0] mram_event_verify_fail;
  logic [MRAM_SUBARRAYS-1:0] mram_event_retire;
  logic mram_event_forward;
  logic mram_event_corrected;
  logic mram_event_uncorrectable;
  logic [MRAM_SUBARRAYS-1:0] mram_event_read;
  logic sram_read;
  logic sram_write;

  bt_mramc #(
      .SETS (SETS),
      .TAG_W(MRAM_TAG_W)
  ) u_mramc (
      .clk                (clk),
      .rst_n              (rst_n),
      .bank_id            (bank_id),
      .mram_if            (mram_if.ctrl),
      .evt_write_o        (mram_event_write),
      .evt_skip_o         (mram_event_skip),
      .evt_verify_fail_o  (mram_event_verify_fail),
      .evt_retire_o       (mram_event_retire),
      .evt_forward_o      (mram_event_forward),
      .evt_corrected_o    (mram_event_corrected),
      .evt_uncorrectable_o(mram_event_uncorrectable),
      .evt_read_o         (mram_event_read)
  );

  assign mram_if.threshold   = cfg.wq_threshold;
  assign mram_if.retry_limit = cfg.retry_limit;

  // RESOURCES
  logic mram_write_pushed;
  logic [NUM_CORES-1:0] egress_spare;
  logic evict_spare;
  egress_alloc_t [NUM_CORES-1:0] p4_egress_first;
  egress_alloc_t [NUM_CORES-1:0] p4_egress_second;
  evict_alloc_t p4_evict_alloc;

  // MIGRATION STEP
  logic migrate_valid;
  migrate_step_t migrate_step;
  logic [LINE_ADDR_W-1:0] migrate_line;
  logic [CORE_W-1:0] migrate_core;
  logic [LINE_W-1:0] migrate_step_data;
  logic migrate_take;

  // P0 SOURCE SELECTION
  // A pass waits in P0 while any pass in P1-P5 has its snoop-filter set, and while P4 writes
  // a single-port RAM that its P1 read needs.
  logic p4_tag_write;
  logic array_stall;
  logic place_stall;
  logic replay_pick_valid;
  logic [REPLAY_W-1:0] replay_pick_index;
  bank_req_t replay_pick_req;
  logic replay_take;
  logic refetch_drop;
  logic refetch_take;
  logic [LINE_ADDR_W-1:0] refetch_line;
  logic scrub_valid;
  logic [LINE_ADDR_W-1:0] scrub_line;
  logic [WAY_W-1:0] scrub_way;
  logic scrub_exact;
  logic scrub_take;
  logic report_pending;
  logic maint_room;

  bt_bank_select #(
      .SETS(SETS)
  ) u_select (
      .clk              (clk),
      .rst_n            (rst_n),
      .p1               (p1),
      .p2               (p2),
      .p3               (p3),
      .p4               (p4),
      .p5               (p5),
      .srsp_head_valid  (srsp_head_valid),
      .srsp_head        (srsp_head),
      .srsp_pop         (srsp_pop),
      .mshr             (mshr),
      .mshr_buffer      (mshr_buffer),
      .backinv          (backinv),
      .retire_valid     (mram_if.retire_valid),
      .retire_set       (mram_if.retire_set),
      .retire_way       (mram_if.retire_way),
      .refetch_valid    (refetch_drop),
      .refetch_line     (refetch_line),
      .refetch_take     (refetch_take),
      .replay_pick_valid(replay_pick_valid),
      .replay_pick_index(replay_pick_index),
      .replay_pick_req  (replay_pick_req),
      .replay_take      (replay_take),
      .head_valid       (head_valid),
      .head             (head),
      .head_pop         (head_pop),
      .quiesce_req      (pwr_if.quiesce_req),
      .step_valid       (pwr_if.step_valid),
      .step_op          (pwr_if.step_op),
      .step_set         (pwr_if.step_set),
      .step_way         (pwr_if.step_way),
      .maint_valid      (maint_if.op_valid && maint_room),
      .maint_op         (maint_if.op),
      .maint_set        (maint_if.set),
      .maint_way        (maint_if.way),
      .maint_addr_line  (maint_if.line),
      .scrub_valid      (scrub_valid),
      .scrub_line       (scrub_line),
      .scrub_way        (scrub_way),
      .scrub_exact      (scrub_exact),
      .scrub_take       (scrub_take),
      .tag_rd_valid     (pwr_if.tag_rd_valid),
      .tag_rd_set       (pwr_if.tag_rd_set),
      .tag_rd_take      (pwr_if.tag_rd_ready),
      .tag_wr_valid     (pwr_if.tag_wr_valid),
      .tag_wr_set       (pwr_if.tag_wr_set),
      .tag_wr_tag       (pwr_if.tag_wr_tag),
      .tag_wr_line_valid(pwr_if.tag_wr_line_valid),
      .tag_wr_dirty     (pwr_if.tag_wr_dirty),
      .tag_wr_poison    (pwr_if.tag_wr_poison),
      .tag_wr_retired   (pwr_if.tag_wr_retired),
      .tag_wr_take      (pwr_if.tag_wr_ready),
      .migrate_valid    (migrate_valid),
      .migrate_step     (migrate_step),
      .migrate_line     (migrate_line),
      .migrate_core     (migrate_core),
      .migrate_data     (migrate_step_data),
      .migrate_take     (migrate_take),
      .bank_ready       (walk_done),
      .tag_port_busy    (p4_tag_write),
      .egress_free      (egress_free),
      .p4_egress_first  (p4_egress_first),
      .p4_egress_second (p4_egress_second),
      .evict_free_count (evict_free_count),
      .p4_evict         (p4_evict_alloc.valid),
      .mram_rd_space    (mram_if.rd_space),
      .mram_wr_space    (mram_if.wr_space),
      .mram_read_valid  (mram_if.rd_valid),
      .mram_write_valid (mram_if.wr_valid),
      .mram_write_pushed(mram_write_pushed),
      .event_free       (event_free),
      .replay_free_count(replay_free_count),
      .egress_spare     (egress_spare),
      .evict_spare      (evict_spare),
      .array_stall      (array_stall),
      .place_stall      (place_stall),
      .p0               (p0)
  );


  // P1-P5
  release_t p4_released;
  logic [LINE_W-1:0] sram_line;
  logic sram_corrected;
  logic sram_uncorrectable;
  logic row_state_corrected;
  logic row_state_uncorrectable;
  logic sf_corrected;
  logic sf_uncorrectable;
  logic [LINE_ADDR_W-1:0] mram_read_line;
  err_report_t row_error;
  err_report_t sram_error;
  logic sram_demand;
  logic scrub_done_found;
  logic [WAY_W-1:0] scrub_done_way;
  logic q_commit;
  logic q_wait;
  blocker_t q_blocker;
  way_state_t [NUM_WAYS-1:0] q_state;
  logic [NUM_WAYS-1:0] q_tag_write;
  logic [NUM_WAYS-1:0][TAG_W-1:0] q_tag;
  logic [SF_WAYS-1:0] q_sf_valid;
  logic [SF_WAYS-1:0] q_sf_exclusive;
  logic [SF_WAYS-1:0][NUM_CORES-1:0] q_sf_presence;
  logic [SF_WAYS-1:0][SF_TAG_W-1:0] q_sf_tag;
  mshr_cmd_t q_mshr_cmd;
  logic q_backinv_alloc;
  logic [BACKINV_W-1:0] q_backinv_index;
  logic q_mram_write;
  logic q_mram_full;
  logic [MRAM_WAY_W-1:0] q_mram_way;
  bank_events_t q_events;
  logic q_refetch_ok;
  logic [EGRESS_SLOT_W-1:0] q_reply_slot;

  logic [LINE_W-1:0] mram_write_data;
  logic migrate_idle;
  logic migrate_event;
  logic [SRAM_WAYS-1:0] migrate_sram_named;
  logic [MIGRATE_BUFFERS-1:0] migrate_hot_valid;
  logic [MIGRATE_BUFFERS-1:0] migrate_cold_valid;
  logic [MIGRATE_BUFFERS-1:0][LINE_ADDR_W-3:0] migrate_cold_key;

  assign p4_tag_write = |q_tag_write;

  bt_bank_pipe #(
      .SETS(SETS)
  ) u_pipe (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .bank_id                (bank_id),
      .walking                (walking),
      .walk_index             (walk_index),
      .p0                     (p0),
      .mshr_freed             (mshr_freed),
      .evict_freed            (evict_freed),
      .replay_free_event      (replay_free_event),
      .replay_free_index      (replay_free_index),
      .releases               (releases),
      .p1                     (p1),
      .p2                     (p2),
      .p3                     (p3),
      .p4                     (p4),
      .p5                     (p5),
      .p4_released            (p4_released),
      .cfg                    (cfg),
      .over_threshold         (mram_if.over_threshold),
      .pair_off               (pwr_if.pair_off_req),
      .mshr                   (mshr),
      .evict_valid            (evict_valid),
      .evict_line             (evict_line),
      .evict_seq              (evict_seq),
      .await_valid            (await_valid),
      .await_line             (await_line),
      .await_seq              (await_seq),
      .replay_valid           (replay_valid),
      .replay_line            (replay_line),
      .replay_older           (replay_older),
      .replay_step_wait       (replay_step_wait),
      .step_offered           (pwr_if.step_valid),
      .egress_spare           (egress_spare),
      .egress_next_slot       (egress_next_slot),
      .evict_spare            (evict_spare),
      .evict_next_index       (evict_next_index),
      .next_write_seq         (next_write_seq),
      .backinv                (backinv),
      .mram_rsp_valid         (mram_if.rsp_valid),
      .mram_rsp_tag           (mram_if.rsp_tag),
      .mram_rsp_data          (mram_if.rsp_data),
      .mram_rsp_status        (mram_if.rsp_status),
      .migrate_valid          (migrate_valid),
      .migrate_step           (migrate_step),
      .migrate_line           (migrate_line),
      .migrate_core           (migrate_core),
      .migrate_data           (migrate_step_data),
      .migrate_take           (migrate_take),
      .migrate_idle           (migrate_idle),
      .migrate_event          (migrate_event),
      .migrate_sram_named     (migrate_sram_named),
      .migrate_hot_valid      (migrate_hot_valid),
      .migrate_cold_valid     (migrate_cold_valid),
      .migrate_cold_key       (migrate_cold_key),
      .place_if               (place_if),
      .event_free             (event_free),
      .mram_read              (mram_if.rd_valid),
      .mram_read_way          (mram_if.rd_way),
      .mram_read_tag          (mram_if.rd_tag),
      .sram_line              (sram_line),
      .sram_corrected         (sram_corrected),
      .sram_uncorrectable     (sram_uncorrectable),
      .row_state_corrected    (row_state_corrected),
      .row_state_uncorrectable(row_state_uncorrectable),
      .sf_corrected           (sf_corrected),
      .sf_uncorrectable       (sf_uncorrectable),
      .mram_read_line         (mram_read_line),
      .row_error              (row_error),
      .sram_error             (sram_error),
      .sram_demand            (sram_demand),
      .scrub_found            (scrub_done_found),
      .scrub_way              (scrub_done_way),
      .q_commit               (q_commit),
      .q_wait                 (q_wait),
      .q_blocker              (q_blocker),
      .q_mram_data            (mram_write_data),
      .q_state                (q_state),
      .q_tag_write            (q_tag_write),
      .q_tag                  (q_tag),
      .q_sf_valid             (q_sf_valid),
      .q_sf_exclusive         (q_sf_exclusive),
      .q_sf_presence          (q_sf_presence),
      .q_sf_tag               (q_sf_tag),
      .q_mshr_cmd             (q_mshr_cmd),
      .q_evict_alloc          (p4_evict_alloc),
      .q_backinv_alloc        (q_backinv_alloc),
      .q_backinv_index        (q_backinv_index),
      .q_egress_first         (p4_egress_first),
      .q_egress_second        (p4_egress_second),
      .q_mram_write           (q_mram_write),
      .q_mram_full            (q_mram_full),
      .q_mram_way             (q_mram_way),
      .q_events               (q_events),
      .q_refetch_ok           (q_refetch_ok),
      .q_reply_slot           (q_reply_slot),
      .q_tag_rsp_valid        (pwr_if.tag_rsp_valid),
      .q_tag_rsp_tag          (pwr_if.tag_rsp_tag),
      .q_tag_rsp_line_valid   (pwr_if.tag_rsp_line_valid),
      .q_tag_rsp_dirty        (pwr_if.tag_rsp_dirty),
      .q_tag_rsp_poison       (pwr_if.tag_rsp_poison),
      .q_tag_rsp_retired      (pwr_if.tag_rsp_retired),
      .sram_read              (sram_read),
      .sram_write             (sram_write)
  );

  // P4 MRAM READ
  assign mram_if.rd_set = set_of(p4.pass.line);

  // RETIREMENT HANDSHAKE
  // The controller is answered when the retirement pass commits.
  assign mram_if.retire_ready = p4.pass.valid && p4.pass.source == SOURCE_RETIRE && q_commit;

  // P4 MRAM WRITE
  assign mram_if.wr_valid = q_mram_write;
  assign mram_if.wr_set   = set_of(p4.pass.line);
  assign mram_if.wr_way   = q_mram_way;
  assign mram_if.wr_data  = mram_write_data;
  assign mram_if.wr_full  = q_mram_full;

  // DATA SIDE
  logic refetch_read;
  logic refetch_busy;

  bt_bank_data u_data (
      .clk               (clk),
      .rst_n             (rst_n),
      .mem_if            (mem_if),
      .p4_pass           (p4.pass),
      .p4_commit         (q_commit),
      .egress_first      (p4_egress_first),
      .egress_second     (p4_egress_second),
      .refetch_ok        (q_refetch_ok),
      .reply_slot        (q_reply_slot),
      .evict_alloc       (p4_evict_alloc),
      .mshr_cmd          (q_mshr_cmd),
      .sram_line         (sram_line),
      .sram_uncorrectable(sram_uncorrectable),
      .sram_corrected    (sram_corrected),
      .mram_rsp_valid    (mram_if.rsp_valid),
      .mram_rsp_tag      (mram_if.rsp_tag),
      .mram_rsp_data     (mram_if.rsp_data),
      .mram_rsp_status   (mram_if.rsp_status),
      .retire_data       (mram_if.retire_data),
      .msg_valid         (port_if.msg_valid),
      .msg               (port_if.msg),
      .msg_ready         (port_if.msg_ready),
      .refetch_drop      (refetch_drop),
      .refetch_line      (refetch_line),
      .refetch_take      (refetch_take),
      .refetch_read      (refetch_read),
      .refetch_busy      (refetch_busy),
      .mshr              (mshr),
      .mshr_buffer       (mshr_buffer),
      .evict_valid       (evict_valid),
      .evict_line        (evict_line),
      .evict_seq         (evict_seq),
      .await_valid       (await_valid),
      .await_line        (await_line),
      .await_seq         (await_seq),
      .evict_free_count  (evict_free_count),
      .evict_next_index  (evict_next_index),
      .next_write_seq    (next_write_seq),
      .write_done_count  (write_done_count),
      .mshr_freed        (mshr_freed),
      .evict_freed       (evict_freed),
      .demand_read       (demand_read),
      .egress_free       (egress_free),
      .egress_next_slot  (egress_next_slot)
  );

  // REPLAY
  // A pass whose blocker was released while it was in P1-P4 enters the buffer awake.
  logic p4_awake;

  always_comb begin
    p4_awake = q_blocker.kind == BLOCK_NONE || released(q_blocker, p4_released | releases) ||
        (q_blocker.kind == BLOCK_WRITE && write_done(q_blocker.id, write_done_count));
  end

  bt_bank_replay u_replay (
      .clk             (clk),
      .rst_n           (rst_n),
      .pick_valid      (replay_pick_valid),
      .pick_index      (replay_pick_index),
      .pick_req        (replay_pick_req),
      .pick_take       (replay_take),
      .insert_valid    (p4.pass.valid && p4.pass.source == SOURCE_CORE && q_wait),
      .update_valid    (p4.pass.valid && p4.pass.source == SOURCE_REPLAY && q_wait),
      .free_valid      (p4.pass.valid && p4.pass.source == SOURCE_REPLAY && q_commit),
      .update_index    (p4.pass.index[REPLAY_W-1:0]),
      .insert_req      (request_of_pass(p4.pass)),
      .blocker         (q_blocker),
      .awake           (p4_awake),
      .releases        (releases),
      .write_done_count(write_done_count),
      .entry_valid     (replay_valid),
      .entry_line      (replay_line),
      .older           (replay_older),
      .free_count      (replay_free_count),
      .step_wait       (replay_step_wait),
      .free_event_valid(replay_free_event),
      .free_event_index(replay_free_index)
  );


  // CREDITS
  // An input-queue entry is freed when its pass commits or enters the replay buffer.
  always_comb begin
    port_if.req_credit = '0;
    if (p4.pass.valid && p4.pass.source == SOURCE_CORE) begin
      port_if.req_credit[p4.pass.core] = 1'b1;
    end
  end

  // POWER AND MAINTENANCE
  bt_bank_activity #(
      .SETS(SETS)
  ) u_activity (
      .clk              (clk),
      .rst_n            (rst_n),
      .walking          (walking),
      .walk_index       (walk_index),
      .walk_done        (walk_done),
      .restore_busy     (pwr_if.restore_busy),
      .bank_ready       (bank_ready),
      .p1_valid         (p1.pass.valid),
      .p2_valid         (p2.pass.valid),
      .p3_valid         (p3.pass.valid),
      .p4_valid         (p4.pass.valid),
      .p5_valid         (p5.pass.valid),
      .p4_source        (p4.pass.source),
      .p4_step_maint    (p4.pass.step_maint),
      .p4_sf_set        (sf_set_of(p4.pass.line)),
      .p4_commit        (q_commit),
      .p4_backinv_alloc (q_backinv_alloc),
      .p4_evict         (p4_evict_alloc.valid),
      .p4_sf_valid      (q_sf_valid),
      .p4_sf_presence   (q_sf_presence),
      .mshr             (mshr),
      .p4_mshr_cmd      (q_mshr_cmd),
      .backinv          (backinv),
      .evict_valid      (evict_valid),
      .await_valid      (await_valid),
      .replay_valid     (replay_valid),
      .refetch_busy     (refetch_busy),
      .refetch_drop     (refetch_drop),
      .refetch_read     (refetch_read),
      .mram_write_pushed(mram_write_pushed),
      .mram_occupancy   (mram_if.occupancy),
      .mram_rd_space    (mram_if.rd_space),
      .migrate_idle     (migrate_idle),
      .head_valid       (head_valid),
      .srsp_head_valid  (srsp_head_valid),
      .scrub_valid      (scrub_valid),
      .report_pending   (report_pending),
      .event_free       (event_free),
      .egress_free      (egress_free),
      .next_write_seq   (next_write_seq),
      .write_done_count (write_done_count),
      .quiesce_req      (pwr_if.quiesce_req),
      .bank_idle        (pwr_if.bank_idle),
      .quiesced         (pwr_if.quiesced),
      .pair_migrating   (migrate_sram_named),
      .pair_busy        (pwr_if.pair_busy),
      .sf_empty         (pwr_if.sf_empty),
      .steps_idle       (pwr_if.steps_idle),
      .step_ready       (pwr_if.step_ready),
      .op_room          (maint_room),
      .op_ready         (maint_if.op_ready),
      .op_done          (maint_if.op_done)
  );

  // EVENTS, SCRUB AND ERROR REPORTS
  // The controller's skip, verify, retire and forward events have no counter of their own.
  // Write-response errors reach the registers from the AXI master, not through the bank, and
  // the wake signals drive the bank's clock gate in bt_l2.
  `pragma diagnostic push
  `pragma diagnostic ignore="-Wunused-but-set-variable"
  logic unused;
  `pragma diagnostic pop

  assign unused = ^{mram_event_skip, mram_event_verify_fail, mram_event_retire,
                    mram_event_forward, mem_if.wr_error, port_if.wake, pwr_if.wake};

  bt_bank_reports #(
      .SETS(SETS)
  ) u_reports (
      .clk                     (clk),
      .clk_free                (clk_free),
      .rst_n                   (rst_n),
      .p3_valid                (p3.pass.valid),
      .row_state_corrected     (row_state_corrected),
      .row_state_uncorrectable (row_state_uncorrectable),
      .sf_corrected            (sf_corrected),
      .sf_uncorrectable        (sf_uncorrectable),
      .p4_valid                (p4.pass.valid),
      .q_events                (q_events),
      .bank_ready              (bank_ready),
      .migrate_event           (migrate_event),
      .mram_event_write        (mram_event_write),
      .mram_event_read         (mram_event_read),
      .sram_read               (sram_read),
      .sram_write              (sram_write),
      .mem_read                (mem_if.rd_valid && mem_if.rd_ready),
      .mram_event_corrected    (mram_event_corrected),
      .mram_event_uncorrectable(mram_event_uncorrectable),
      .demand_read             (demand_read),
      .array_stall             (array_stall),
      .place_stall             (place_stall),
      .sram_corrected          (sram_corrected),
      .sram_uncorrectable      (sram_uncorrectable),
      .row_error               (row_error),
      .sram_error              (sram_error),
      .sram_demand             (sram_demand),
      .mram_issue              (mram_if.rd_valid),
      .mram_issue_tag          (mram_if.rd_tag),
      .mram_issue_line         (mram_read_line),
      .mram_issue_way          (mram_if.rd_way),
      .mram_rsp_valid          (mram_if.rsp_valid),
      .mram_rsp_tag            (mram_if.rsp_tag),
      .mram_rsp_status         (mram_if.rsp_status),
      .mram_rsp_syndrome       (mram_if.rsp_syndrome),
      .scrub_enable            (cfg.scrub_en && walk_done),
      .scrub_interval          (cfg.scrub_interval),
      .scrub_stop              (pwr_if.quiesce_req),
      .scrub_valid             (scrub_valid),
      .scrub_line              (scrub_line),
      .scrub_way               (scrub_way),
      .scrub_exact             (scrub_exact),
      .scrub_take              (scrub_take),
      .scrub_done              (p4.pass.valid && p4.pass.source == SOURCE_SCRUB),
      .scrub_done_found        (scrub_done_found),
      .scrub_done_way          (scrub_done_way),
      .scrub_wake              (scrub_wake),
      .events                  (events),
      .err_report              (err_report),
      .err_lost                (err_lost),
      .report_pending          (report_pending)
  );

endmodule
