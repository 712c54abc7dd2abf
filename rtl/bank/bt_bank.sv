// One L2 bank: the home node of its lines, with its tag pipeline, buffers and MRAM controller.
module bt_bank
  import bt_pkg::*;
  import bt_bank_pkg::*;
#(
    parameter int BANK = 0,
    parameter int SETS = 1024
) (
    input  logic                clk,
    input  logic                rst_n,
           bt_bank_port_if.bank port_if,
           bt_mem_if.bank       mem_if,
           bt_place_if.bank     place_if,
           bt_pwr_if.bank       pwr_if,
           bt_maint_if.bank     maint_if,
    input  bank_cfg_t           cfg,
    output bank_events_t        events
);

  localparam int SET_W = $clog2(SETS);
  localparam int TAG_W = LINE_ADDR_W - 2 - SET_W;
  localparam int SF_SET_W = SET_W - 2;
  localparam int SF_TAG_W = LINE_ADDR_W - 2 - SF_SET_W;
  localparam int SF_SETS = SETS / SF_SETS_DIVISOR;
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

  // INITIALIZATION WALK
  // Every tag, way-state, replacement, filter and decision entry is written before ready rises.
  logic [WALK_W-1:0] walk_index;
  logic walking;
  logic bank_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_index <= '0;
      walking <= 1'b1;
      bank_ready <= 1'b0;
    end else if (walking) begin
      walk_index <= walk_index + WALK_W'(1);
      if (walk_index == WALK_W'(WALK - 1)) begin
        walking <= 1'b0;
        bank_ready <= 1'b1;
      end
    end
  end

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
  typedef struct packed {
    pass_t                pass;
    logic [NUM_CORES-1:0] egress;  // reserved entries, one per core
    logic                 evict;   // reserved eviction entry
  } stage_t;

  stage_t p1;
  stage_t p2;
  stage_t p3;
  stage_t p4;
  stage_t p0;
  logic p0_go;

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
  // Write-response errors are logged and raised as an interrupt by the AXI master.
  /* verilator lint_off UNUSEDSIGNAL */
  logic write_error;
  /* verilator lint_on UNUSEDSIGNAL */
  backinv_t [BACKINV_ENTRIES-1:0] backinv;
  logic [BACKINV_ENTRIES-1:0] backinv_freed;
  logic [REPLAY_ENTRIES-1:0] replay_valid;
  logic [REPLAY_ENTRIES-1:0][LINE_ADDR_W-1:0] replay_line;
  logic [REPLAY_ENTRIES-1:0][REPLAY_ENTRIES-1:0] replay_older;
  logic [REPLAY_W:0] replay_free_count;
  logic replay_free_event;
  logic [REPLAY_W-1:0] replay_free_index;
  logic [NUM_CORES-1:0][EGRESS_SLOT_W:0] egress_free;
  logic [NUM_CORES-1:0][EGRESS_SLOT_W-1:0] egress_next_slot;
  logic [EVENT_SPACE_W-1:0] event_free;
  release_t releases;

  always_comb begin
    releases.mshr = mshr_freed;
    releases.backinv = backinv_freed;
    releases.replay = '0;
    if (replay_free_event) releases.replay[replay_free_index] = 1'b1;
    releases.evict = evict_freed;
  end

  // MRAM CONTROLLER
  bt_mram_if #(
      .SET_W(SET_W),
      .TAG_W(MRAM_TAG_W)
  ) mram_if ();

  // The controller's per-sub-array events go to the event counters, which are not wired yet.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MRAM_SUBARRAYS-1:0] mram_event_write;
  logic [MRAM_SUBARRAYS-1:0] mram_event_skip;
  logic [MRAM_SUBARRAYS-1:0] mram_event_verify_fail;
  logic [MRAM_SUBARRAYS-1:0] mram_event_retire;
  logic mram_event_forward;
  logic mram_event_corrected;
  logic mram_event_uncorrectable;
  /* verilator lint_on UNUSEDSIGNAL */

  bt_mramc #(
      .BANK (BANK),
      .SETS (SETS),
      .TAG_W(MRAM_TAG_W)
  ) u_mramc (
      .clk                (clk),
      .rst_n              (rst_n),
      .mram_if            (mram_if.ctrl),
      .evt_write_o        (mram_event_write),
      .evt_skip_o         (mram_event_skip),
      .evt_verify_fail_o  (mram_event_verify_fail),
      .evt_retire_o       (mram_event_retire),
      .evt_forward_o      (mram_event_forward),
      .evt_corrected_o    (mram_event_corrected),
      .evt_uncorrectable_o(mram_event_uncorrectable)
  );

  assign mram_if.threshold = cfg.wq_threshold;
  assign mram_if.retry_limit = cfg.retry_limit;
  assign mram_if.retire_ready = 1'b0;

  // RESOURCE ACCOUNTING
  // Every pass in flight may still push one MRAM read (P3), one MRAM write (P4) and two events.
  logic [2:0] inflight_p13;
  logic [2:0] inflight_p14;
  logic [2:0] inflight_core;
  logic [NUM_CORES-1:0][2:0] egress_reserved;
  logic [3:0] evict_reserved;
  logic mram_read_pushed;
  logic mram_write_pushed;
  logic resources_ok;
  logic [NUM_CORES-1:0] egress_room;
  logic evict_room;
  logic [NUM_CORES-1:0] egress_spare;
  logic evict_spare;
  egress_alloc_t [NUM_CORES-1:0] p4_egress_first;
  egress_alloc_t [NUM_CORES-1:0] p4_egress_second;
  evict_alloc_t p4_evict_alloc;

  always_comb begin
    inflight_p13 = 3'(p1.pass.valid) + 3'(p2.pass.valid) + 3'(p3.pass.valid);
    inflight_p14 = inflight_p13 + 3'(p4.pass.valid);
    inflight_core = 3'(p1.pass.valid && p1.pass.source == SOURCE_CORE)
        + 3'(p2.pass.valid && p2.pass.source == SOURCE_CORE)
        + 3'(p3.pass.valid && p3.pass.source == SOURCE_CORE)
        + 3'(p4.pass.valid && p4.pass.source == SOURCE_CORE);
    for (int c = 0; c < NUM_CORES; c++) begin
      egress_reserved[c] = 3'(p1.egress[c]) + 3'(p2.egress[c]) + 3'(p3.egress[c])
          + 3'(p4_egress_first[c].valid) + 3'(p4_egress_second[c].valid);
      egress_room[c] = 4'(egress_free[c]) >= 4'(egress_reserved[c]) + 4'd1;
      egress_spare[c] = 4'(egress_free[c]) >= 4'(egress_reserved[c]) + 4'd2;
    end
    evict_reserved = 4'(p1.evict) + 4'(p2.evict) + 4'(p3.evict) + 4'(p4_evict_alloc.valid);
    evict_room = 5'(evict_free_count) >= 5'(evict_reserved) + 5'd1;
    evict_spare = 5'(evict_free_count) >= 5'(evict_reserved) + 5'd2;
    resources_ok = bank_ready
        && (6'(mram_if.rd_space) >= 6'(mram_read_pushed) + 6'(inflight_p13) + 6'd1)
        && (6'(mram_if.wr_space) >= 6'(mram_write_pushed) + 6'(inflight_p14) + 6'd1)
        && (6'(event_free) >= 6'(inflight_p14) * 6'd2 + 6'd2);
  end

  // P0 SOURCE SELECTION
  // Sources in priority order: snoop responses, MSHR completions, replay, then cores in turn.
  // A pass waits in P0 while any pass in P1-P4 has its snoop-filter set, and while P4 writes
  // the tag array, whose single port it would need.
  logic p4_tag_write;
  logic [CORE_W-1:0] round_robin;
  logic replay_pick_valid;
  logic [REPLAY_W-1:0] replay_pick_index;
  bank_req_t replay_pick_req;
  logic replay_take;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic set_busy(input logic [LINE_ADDR_W-1:0] line, input stage_t s1,
                                    input stage_t s2, input stage_t s3, input stage_t s4);
    logic [SF_SET_W-1:0] set;
    set = sf_set_of(line);
    return (s1.pass.valid && sf_set_of(
        s1.pass.line
    ) == set) || (s2.pass.valid && sf_set_of(
        s2.pass.line
    ) == set) || (s3.pass.valid && sf_set_of(
        s3.pass.line
    ) == set) || (s4.pass.valid && sf_set_of(
        s4.pass.line
    ) == set);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic pass_t pass_of_request(input bank_req_t req, input source_e source,
                                            input logic [3:0] index);
    pass_t pass;
    pass = '0;
    pass.valid = 1'b1;
    pass.source = source;
    pass.index = index;
    pass.core = req.core;
    pass.opcode = req.opcode;
    pass.id = req.id;
    pass.line = req.addr[ADDR_W-1:OFFSET_W];
    pass.offset = req.addr[OFFSET_W-1:0];
    pass.pc = req.pc;
    pass.amo_op = req.amo_op;
    pass.amo_size64 = req.amo_size64;
    pass.prefetch = req.prefetch;
    pass.poison = req.poison;
    pass.data = req.data;
    return pass;
  endfunction

  function automatic logic room_for(input logic [NUM_CORES-1:0] need,
                                    input logic [NUM_CORES-1:0] room);
    return (need & ~room) == '0;
  endfunction

  always_comb begin
    logic [LINE_ADDR_W-1:0] srsp_line;
    logic mshr_found;
    logic [MSHR_W-1:0] mshr_pick;
    logic [NUM_CORES-1:0] mshr_need;
    logic core_found;
    logic [CORE_W-1:0] core_pick;

    p0 = '0;
    p0_go = 1'b0;
    head_pop = '0;
    srsp_pop = 1'b0;
    replay_take = 1'b0;
    mshr_found = 1'b0;
    mshr_pick = '0;
    core_found = 1'b0;
    core_pick = '0;

    // snoop response
    if (srsp_head.slot >= 4'(BACKINV_SLOT_BASE)) begin
      srsp_line = backinv[srsp_head.slot[BACKINV_W-1:0]].line;
    end else begin
      srsp_line = mshr[srsp_head.slot[MSHR_W-1:0]].line;
    end

    // MSHR completion
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (mshr[m].valid && (mshr[m].phase == MSHR_READY || mshr[m].phase == MSHR_ACK)) begin
        mshr_found = 1'b1;
        mshr_pick  = MSHR_W'(m);
      end
    end
    mshr_need = mshr[mshr_pick].target | (NUM_CORES'(1) << mshr[mshr_pick].core);

    // cores in turn
    for (int i = NUM_CORES - 1; i >= 0; i--) begin
      logic [CORE_W-1:0] c;
      c = round_robin + CORE_W'(i);
      if (head_valid[c] && egress_room[c] && !set_busy(
              head[c].addr[ADDR_W-1:OFFSET_W], p1, p2, p3, p4
          )) begin
        core_found = 1'b1;
        core_pick  = c;
      end
    end

    if (resources_ok && !p4_tag_write) begin
      if (srsp_head_valid && !set_busy(
              srsp_line, p1, p2, p3, p4
          ) && (srsp_head.resp != SRSP_HIT_DIRTY || evict_room)) begin
        p0.pass.valid = 1'b1;
        p0.pass.source = SOURCE_SNOOP_RSP;
        p0.pass.index = srsp_head.slot;
        p0.pass.core = srsp_head.core;
        p0.pass.line = srsp_line;
        p0.pass.snoop_rsp = srsp_head.resp;
        p0.pass.poison = srsp_head.poison;
        p0.pass.data = srsp_head.data;
        p0.evict = srsp_head.resp == SRSP_HIT_DIRTY;
        srsp_pop = 1'b1;
      end else if (mshr_found && room_for(
              mshr_need, egress_room
          ) && !set_busy(
              mshr[mshr_pick].line, p1, p2, p3, p4
          )) begin
        p0.pass.valid = 1'b1;
        p0.pass.source = SOURCE_MSHR;
        p0.pass.index = 4'(mshr_pick);
        p0.pass.core = mshr[mshr_pick].core;
        p0.pass.opcode = mshr[mshr_pick].opcode;
        p0.pass.line = mshr[mshr_pick].line;
        p0.pass.poison = mshr[mshr_pick].poison;
        p0.pass.data = mshr_buffer[mshr_pick];
        p0.egress = mshr_need;
      end else if (replay_pick_valid && egress_room[replay_pick_req.core] && !set_busy(
              replay_pick_req.addr[ADDR_W-1:OFFSET_W], p1, p2, p3, p4
          )) begin
        p0.pass = pass_of_request(replay_pick_req, SOURCE_REPLAY, 4'(replay_pick_index));
        p0.egress = NUM_CORES'(1) << replay_pick_req.core;
        replay_take = 1'b1;
      end else if (core_found && (4'(replay_free_count) >= 4'(inflight_core) + 4'd1)) begin
        p0.pass = pass_of_request(head[core_pick], SOURCE_CORE, 4'd0);
        p0.egress = NUM_CORES'(1) << core_pick;
        head_pop[core_pick] = 1'b1;
      end
    end
    p0_go = p0.pass.valid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      round_robin <= '0;
    end else if (|head_pop) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (head_pop[c]) round_robin <= CORE_W'(c + 1);
      end
    end
  end

  // P0 ARRAY READS
  logic [SET_W-1:0] p0_set;
  logic [SIG_INDEX_W-1:0] p0_sig;

  assign p0_set = set_of(p0.pass.line);
  assign p0_sig = {p0.pass.core, p0.pass.pc[7:0] ^ {4'b0, p0.pass.pc[11:8]}};

  // P1 ADDRESS MATCHES
  typedef struct packed {
    logic [MSHRS-1:0]           mshr;
    logic                       write;
    logic [WRITE_SEQ_W-1:0]     write_seq;
    logic [BACKINV_ENTRIES-1:0] backinv;
    logic [REPLAY_ENTRIES-1:0]  replay;
  } match_t;

  match_t   p1_match;
  match_t   p2_match;
  match_t   p3_match;
  release_t p2_released;
  release_t p3_released;
  release_t p4_released;

  always_comb begin
    p1_match = '0;
    for (int m = 0; m < MSHRS; m++) begin
      p1_match.mshr[m] = mshr[m].valid && mshr[m].line == p1.pass.line;
    end
    for (int e = 0; e < EVICT_ENTRIES; e++) begin
      if (evict_valid[e] && evict_line[e] == p1.pass.line) begin
        p1_match.write = 1'b1;
        p1_match.write_seq = evict_seq[e];
      end
    end
    for (int a = 0; a < AWR_ENTRIES; a++) begin
      if (await_valid[a] && await_line[a] == p1.pass.line && !p1_match.write) begin
        p1_match.write = 1'b1;
        p1_match.write_seq = await_seq[a];
      end
    end
    for (int b = 0; b < BACKINV_ENTRIES; b++) begin
      p1_match.backinv[b] = backinv[b].valid && backinv[b].line == p1.pass.line;
    end
    for (int i = 0; i < REPLAY_ENTRIES; i++) begin
      p1_match.replay[i] = replay_valid[i] && replay_line[i] == p1.pass.line
          && !(p1.pass.source == SOURCE_REPLAY && p1.pass.index == 4'(i));
    end
  end

  // PIPELINE ADVANCE
  // P1-P4 never stall, so each stage register simply follows the one before it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1 <= '0;
      p2 <= '0;
      p3 <= '0;
      p4 <= '0;
    end else begin
      p1 <= p0;
      p2 <= p1;
      p3 <= p2;
      p4 <= p3;
    end
  end

  always_ff @(posedge clk) begin
    p2_match <= p1_match;
    p3_match <= p2_match;
    p2_released <= releases;
    p3_released <= p2_released | releases;
    p4_released <= p3_released | releases;
  end

  // ARRAYS
  logic [NUM_WAYS-1:0][TAG_W-1:0] row_tag;
  logic [NUM_WAYS-1:0][SIG_INDEX_W-1:0] row_sig;
  logic [NUM_WAYS-1:0] row_tag_corrected;
  logic [NUM_WAYS-1:0] row_tag_uncorrectable;
  way_state_t [NUM_WAYS-1:0] row_state;
  logic row_state_corrected;
  logic row_state_uncorrectable;
  logic [NUM_WAYS-1:0][WAY_W-1:0] row_age;
  logic [LINE_W-1:0] sram_line;
  logic sram_corrected;
  logic sram_uncorrectable;

  logic d_commit;
  logic d_wait;
  blocker_t d_blocker;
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
  logic d_backinv_done;
  egress_alloc_t [NUM_CORES-1:0] d_egress_first;
  egress_alloc_t [NUM_CORES-1:0] d_egress_second;
  logic d_sram_valid;
  logic d_sram_write;
  logic [1:0] d_sram_way;
  logic d_mram_read;
  logic d_mram_write;
  logic d_mram_full;
  logic [MRAM_WAY_W-1:0] d_mram_way;
  logic [MRAM_TAG_W-1:0] d_mram_tag;
  logic [1:0] d_event_push;
  place_event_t [1:0] d_event_data;
  logic d_bypass_tick;
  bank_events_t d_events;

  // P4 registers of the decision
  logic q_commit;
  logic q_wait;
  blocker_t q_blocker;
  way_state_t [NUM_WAYS-1:0] q_state;
  logic [NUM_WAYS-1:0][WAY_W-1:0] q_age;
  logic [NUM_WAYS-1:0] q_tag_write;
  logic [NUM_WAYS-1:0][TAG_W-1:0] q_tag;
  logic [NUM_WAYS-1:0][SIG_INDEX_W-1:0] q_sig;
  logic [SF_WAYS-1:0] q_sf_valid;
  logic [SF_WAYS-1:0] q_sf_exclusive;
  logic [SF_WAYS-1:0][NUM_CORES-1:0] q_sf_presence;
  logic [SF_WAYS-1:0][SF_TAG_W-1:0] q_sf_tag;
  mshr_cmd_t q_mshr_cmd;
  logic q_backinv_alloc;
  logic [BACKINV_W-1:0] q_backinv_index;
  logic [LINE_ADDR_W-1:0] q_backinv_line;
  logic [NUM_CORES-1:0] q_backinv_pending;
  logic q_backinv_done;
  logic q_mram_write;
  logic q_mram_full;
  logic [MRAM_WAY_W-1:0] q_mram_way;
  logic [1:0] q_event_push;
  logic q_bypass_tick;
  place_event_t [1:0] q_event_data;
  bank_events_t q_events;

  assign p4_tag_write = |q_tag_write;

  bt_bank_arrays #(
      .SETS(SETS)
  ) u_arrays (
      .clk                (clk),
      .init_valid         (walking && walk_index < WALK_W'(SETS)),
      .init_set           (walk_index[SET_W-1:0]),
      .read_valid         (p0_go),
      .read_set           (p0_set),
      .tag                (row_tag),
      .sig                (row_sig),
      .tag_corrected      (row_tag_corrected),
      .tag_uncorrectable  (row_tag_uncorrectable),
      .state              (row_state),
      .state_corrected    (row_state_corrected),
      .state_uncorrectable(row_state_uncorrectable),
      .age                (row_age),
      .data_valid         (d_sram_valid),
      .data_write         (d_sram_write),
      .data_way           (d_sram_way),
      .data_set           (set_of(p3.pass.line)),
      .data_in            (p3.pass.data),
      .data_out           (sram_line),
      .data_corrected     (sram_corrected),
      .data_uncorrectable (sram_uncorrectable),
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
  logic sf_corrected;
  logic sf_uncorrectable;
  logic [NUM_WAYS-1:0] way_held;
  logic [SF_WAYS-1:0] sf_held;

  // Ways and filter entries named by an MSHR of this set are never victims.
  always_comb begin
    way_held = '0;
    sf_held  = '0;
    for (int m = 0; m < MSHRS; m++) begin
      if (mshr[m].valid && mshr[m].hold_way && set_of(mshr[m].line) == set_of(p3.pass.line)) begin
        way_held[mshr[m].way] = 1'b1;
      end
      if (mshr[m].valid && mshr[m].hold_sf && sf_set_of(
              mshr[m].line
          ) == sf_set_of(
              p3.pass.line
          )) begin
        sf_held[mshr[m].sf_way] = 1'b1;
      end
    end
  end

  bt_snoopf #(
      .SETS(SETS)
  ) u_snoopf (
      .clk                  (clk),
      .rst_n                (rst_n),
      .init_valid           (walking && walk_index < WALK_W'(SF_SETS)),
      .init_set             (walk_index[SF_SET_W-1:0]),
      .read_valid           (p0_go),
      .read_set             (sf_set_of(p0.pass.line)),
      .lookup_line          (p3.pass.line),
      .held                 (sf_held),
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
      .backinv_done         (q_backinv_done),
      .backinv_done_index   (p4.pass.index[BACKINV_W-1:0]),
      .backinv_done_core    (p4.pass.core),
      .backinv              (backinv),
      .backinv_freed        (backinv_freed)
  );

  // PLACEMENT
  place_decision_t decision;
  logic [3:0] bypass_count;

  bt_bank_place u_place (
      .clk       (clk),
      .rst_n     (rst_n),
      .place_if  (place_if),
      .init_valid(walking && walk_index < WALK_W'(PLACE_ENTRIES)),
      .init_index(walk_index[SIG_INDEX_W-1:0]),
      .read_valid(p0_go),
      .read_index(p0_sig),
      .decision  (decision),
      .event_push(q_event_push & {2{p4.pass.valid}}),
      .event_data(q_event_data),
      .free_count(event_free)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) bypass_count <= '0;
    else if (p4.pass.valid && q_bypass_tick) bypass_count <= bypass_count + 4'd1;
  end


  // P3 DECISION
  logic [MSHRS-1:0] mshr_free;
  logic [BACKINV_ENTRIES-1:0] backinv_free;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) mshr_free[m] = !mshr[m].valid;
    if (q_mshr_cmd.cmd == MSHR_CMD_ALLOC) mshr_free[q_mshr_cmd.index] = 1'b0;
    for (int b = 0; b < BACKINV_ENTRIES; b++) backinv_free[b] = !backinv[b].valid;
    if (q_backinv_alloc) backinv_free[q_backinv_index] = 1'b0;
  end

  bt_bank_decide #(
      .BANK(BANK),
      .SETS(SETS)
  ) u_decide (
      .pass                 (p3.pass),
      .cfg                  (cfg),
      .over_threshold       (mram_if.over_threshold),
      .tag                  (row_tag),
      .sig                  (row_sig),
      .tag_corrected        (row_tag_corrected),
      .tag_uncorrectable    (row_tag_uncorrectable),
      .state                (row_state),
      .age                  (row_age),
      .way_held             (way_held),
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
      .mshr_match           (p3_match.mshr),
      .write_match          (p3_match.write),
      .write_match_seq      (p3_match.write_seq),
      .backinv_match        (p3_match.backinv),
      .replay_match         (p3_match.replay),
      .replay_older         (replay_older),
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
      .events               (d_events)
  );

  // MRAM read issue in P3
  assign mram_if.rd_valid = d_mram_read;
  assign mram_if.rd_set   = set_of(p3.pass.line);
  assign mram_if.rd_way   = d_mram_way;
  assign mram_if.rd_tag   = d_mram_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mram_read_pushed  <= 1'b0;
      mram_write_pushed <= 1'b0;
    end else begin
      mram_read_pushed  <= mram_if.rd_valid;
      mram_write_pushed <= mram_if.wr_valid;
    end
  end

  // P4 REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_commit <= 1'b0;
      q_wait <= 1'b0;
      q_tag_write <= '0;
      q_mshr_cmd <= '0;
      p4_evict_alloc <= '0;
      q_backinv_alloc <= 1'b0;
      q_backinv_done <= 1'b0;
      p4_egress_first <= '0;
      p4_egress_second <= '0;
      q_mram_write <= 1'b0;
      q_event_push <= '0;
      q_bypass_tick <= 1'b0;
      q_events <= '0;
    end else begin
      q_commit <= d_commit;
      q_wait <= d_wait;
      q_tag_write <= d_tag_write;
      q_mshr_cmd <= d_mshr_cmd;
      p4_evict_alloc <= d_evict_alloc;
      q_backinv_alloc <= d_backinv_alloc;
      q_backinv_done <= d_backinv_done;
      p4_egress_first <= d_egress_first;
      p4_egress_second <= d_egress_second;
      q_mram_write <= d_mram_write;
      q_event_push <= d_event_push;
      q_bypass_tick <= d_bypass_tick;
      q_events <= d_events;
    end
  end

  always_ff @(posedge clk) begin
    q_blocker <= d_blocker;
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
    q_mram_full <= d_mram_full;
    q_mram_way <= d_mram_way;
    q_event_data <= d_event_data;
  end

  // P4 MRAM WRITE
  assign mram_if.wr_valid = q_mram_write;
  assign mram_if.wr_set   = set_of(p4.pass.line);
  assign mram_if.wr_way   = q_mram_way;
  assign mram_if.wr_data  = p4.pass.data;
  assign mram_if.wr_full  = q_mram_full;

  // MRAM READ DATA
  logic mram_to_evict;
  logic mram_to_egress;
  logic [NUM_CORES-1:0] mram_core_select;
  logic mram_poison;

  assign mram_to_evict = mram_if.rsp_valid && mram_if.rsp_tag[MRAM_TAG_W-1];
  assign mram_to_egress = mram_if.rsp_valid && !mram_if.rsp_tag[MRAM_TAG_W-1];
  assign mram_core_select = NUM_CORES'(1) << mram_if.rsp_tag[EGRESS_SLOT_W+:CORE_W];
  assign mram_poison = mram_if.rsp_status == ECC_UNCORRECTABLE;

  // MSHRS AND EVICTIONS
  logic [LINE_W-1:0] evict_data;
  evict_alloc_t evict_alloc_fixed;

  always_comb begin
    evict_data = (p4_evict_alloc.source == DATA_SRAM) ? sram_line : p4.pass.data;
    evict_alloc_fixed = p4_evict_alloc;
    if (p4_evict_alloc.source == DATA_SRAM) begin
      evict_alloc_fixed.poison = p4_evict_alloc.poison || sram_uncorrectable;
    end
  end

  bt_mshr u_mshr (
      .clk             (clk),
      .rst_n           (rst_n),
      .cmd             (q_mshr_cmd),
      .cmd_data        (p4.pass.data),
      .evict_alloc     (evict_alloc_fixed),
      .evict_data      (evict_data),
      .mram_valid      (mram_to_evict),
      .mram_index      (mram_if.rsp_tag[EVICT_W-1:0]),
      .mram_data       (mram_if.rsp_data),
      .mram_poison     (mram_poison),
      .mem_if          (mem_if),
      .entry           (mshr),
      .buffer          (mshr_buffer),
      .evict_valid     (evict_valid),
      .evict_line      (evict_line),
      .evict_seq       (evict_seq),
      .await_valid     (await_valid),
      .await_line      (await_line),
      .await_seq       (await_seq),
      .evict_free_count(evict_free_count),
      .evict_next_index(evict_next_index),
      .next_write_seq  (next_write_seq),
      .write_done_count(write_done_count),
      .mshr_freed      (mshr_freed),
      .evict_freed     (evict_freed),
      .write_error     (write_error)
  );

  // EGRESS
  bt_bank_egress u_egress (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_first     (p4_egress_first),
      .alloc_second    (p4_egress_second),
      .sram_data       (sram_line),
      .sram_poison     (sram_uncorrectable),
      .mram_valid      (mram_to_egress),
      .mram_core_select(mram_core_select),
      .mram_slot       (mram_if.rsp_tag[EGRESS_SLOT_W-1:0]),
      .mram_data       (mram_if.rsp_data),
      .mram_poison     (mram_poison),
      .msg_valid       (port_if.msg_valid),
      .msg             (port_if.msg),
      .msg_ready       (port_if.msg_ready),
      .free_count      (egress_free),
      .next_slot       (egress_next_slot)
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
      .free_event_valid(replay_free_event),
      .free_event_index(replay_free_index)
  );

  // Source, index and snoop fields of a pass do not go back into a request.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_req_t request_of_pass(input pass_t pass);
    bank_req_t req;
    req.core = pass.core;
    req.opcode = pass.opcode;
    req.id = pass.id;
    req.addr = {pass.line, pass.offset};
    req.pc = pass.pc;
    req.amo_op = pass.amo_op;
    req.amo_size64 = pass.amo_size64;
    req.prefetch = pass.prefetch;
    req.poison = pass.poison;
    req.data = pass.data;
    return req;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // CREDITS
  // An input-queue entry is freed when its pass commits or enters the replay buffer.
  always_comb begin
    port_if.req_credit = '0;
    if (p4.pass.valid && p4.pass.source == SOURCE_CORE) begin
      port_if.req_credit[p4.pass.core] = 1'b1;
    end
  end

  // EVENTS
  logic p4_row_corrected;
  logic p4_row_uncorrectable;

  always_ff @(posedge clk) begin
    p4_row_corrected <= p3.pass.valid && (row_state_corrected || sf_corrected);
    p4_row_uncorrectable <= p3.pass.valid && (row_state_uncorrectable || sf_uncorrectable);
  end

  always_comb begin
    events = p4.pass.valid ? q_events : '0;
    events.ecc_corrected = events.ecc_corrected || (p4.pass.valid && sram_corrected)
        || p4_row_corrected || mram_event_corrected;
    events.ecc_uncorrectable = events.ecc_uncorrectable || (p4.pass.valid && sram_uncorrectable)
        || p4_row_uncorrectable || mram_event_uncorrectable;
  end

  // POWER AND MAINTENANCE
  // Way-pair gating, quiesce and maintenance operations are not taken yet.
  logic idle;

  always_comb begin
    idle = !p1.pass.valid && !p2.pass.valid && !p3.pass.valid && !p4.pass.valid
        && head_valid == '0 && !srsp_head_valid && replay_valid == '0
        && evict_valid == '0 && await_valid == '0 && mram_if.occupancy == '0;
    for (int m = 0; m < MSHRS; m++) if (mshr[m].valid) idle = 1'b0;
  end

  assign pwr_if.bank_idle  = idle && bank_ready;
  assign pwr_if.pair_off   = '0;
  assign pwr_if.quiesced   = 1'b0;
  assign maint_if.op_ready = 1'b0;
  assign maint_if.op_done  = 1'b0;

endmodule
