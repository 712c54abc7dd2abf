// P0 source selection of the bank pipeline, with the set-conflict stall and reservations.
module bt_bank_select
  import bt_pkg::*;
  import bt_bank_pkg::*;
  import bt_migrate_pkg::*;
#(
    parameter int SETS = 1024,
    localparam int SET_W = $clog2(SETS),
    localparam int SF_SET_W = SET_W - 2,
    localparam int TAG_W = LINE_ADDR_W - 2 - SET_W,
    localparam int MRAM_SPACE_W = $clog2(MRAM_WQ_ENTRIES + 1),
    localparam int EVENT_SPACE_W = $clog2(EVENT_FIFO_DEPTH) + 1
) (
    input logic clk,
    input logic rst_n,

    // passes in P1-P5
    input stage_t p1,
    input stage_t p2,
    input stage_t p3,
    input stage_t p4,
    input stage_t p5,

    // sources
    input  logic                                        srsp_head_valid,
    input  snp_rsp_t                                    srsp_head,
    output logic                                        srsp_pop,
    input  mshr_t     [          MSHRS-1:0]             mshr,
    input  logic      [          MSHRS-1:0][LINE_W-1:0] mshr_buffer,
    input  backinv_t  [BACKINV_ENTRIES-1:0]             backinv,
    input  logic                                        retire_valid,
    input  logic      [          SET_W-1:0]             retire_set,
    input  logic      [     MRAM_WAY_W-1:0]             retire_way,
    input  logic                                        refetch_valid,
    input  logic      [    LINE_ADDR_W-1:0]             refetch_line,
    output logic                                        refetch_take,
    input  logic                                        replay_pick_valid,
    input  logic      [       REPLAY_W-1:0]             replay_pick_index,
    input  bank_req_t                                   replay_pick_req,
    output logic                                        replay_take,
    input  logic      [      NUM_CORES-1:0]             head_valid,
    input  bank_req_t [      NUM_CORES-1:0]             head,
    output logic      [      NUM_CORES-1:0]             head_pop,

    // power and maintenance
    input  logic                                   quiesce_req,
    input  logic                                   step_valid,
    input  maint_op_e                              step_op,
    input  logic      [      SET_W-1:0]            step_set,
    input  logic      [      WAY_W-1:0]            step_way,
    input  logic                                   maint_valid,
    input  maint_op_e                              maint_op,
    input  logic      [      SET_W-1:0]            maint_set,
    input  logic      [      WAY_W-1:0]            maint_way,
    input  logic      [LINE_ADDR_W-1:0]            maint_addr_line,    // by-address operations
    input  logic                                   scrub_valid,
    input  logic      [LINE_ADDR_W-1:0]            scrub_line,
    input  logic      [      WAY_W-1:0]            scrub_way,
    input  logic                                   scrub_exact,
    output logic                                   scrub_take,
    input  logic                                   tag_rd_valid,
    input  logic      [      SET_W-1:0]            tag_rd_set,
    output logic                                   tag_rd_take,
    input  logic                                   tag_wr_valid,
    input  logic      [      SET_W-1:0]            tag_wr_set,
    input  logic      [  MRAM_WAYS-1:0][TAG_W-1:0] tag_wr_tag,
    input  logic      [  MRAM_WAYS-1:0]            tag_wr_line_valid,
    input  logic      [  MRAM_WAYS-1:0]            tag_wr_dirty,
    input  logic      [  MRAM_WAYS-1:0]            tag_wr_poison,
    input  logic      [  MRAM_WAYS-1:0]            tag_wr_retired,
    output logic                                   tag_wr_take,

    // migration steps
    input  logic                            migrate_valid,
    input  migrate_step_t                   migrate_step,
    input  logic          [LINE_ADDR_W-1:0] migrate_line,
    input  logic          [     CORE_W-1:0] migrate_core,
    input  logic          [     LINE_W-1:0] migrate_data,
    output logic                            migrate_take,

    // resources
    input logic bank_ready,
    input logic tag_port_busy,  // P4 writes the tag array
    input logic [NUM_CORES-1:0][EGRESS_SLOT_W:0] egress_free,
    input egress_alloc_t [NUM_CORES-1:0] p4_egress_first,
    input egress_alloc_t [NUM_CORES-1:0] p4_egress_second,
    input logic [EVICT_W:0] evict_free_count,
    input logic p4_evict,
    input logic [MRAM_SPACE_W-1:0] mram_rd_space,
    input logic [MRAM_SPACE_W-1:0] mram_wr_space,
    input logic mram_read_valid,
    input logic mram_write_valid,
    output logic mram_write_pushed,
    input logic [EVENT_SPACE_W-1:0] event_free,
    input logic [REPLAY_W:0] replay_free_count,
    output logic [NUM_CORES-1:0] egress_spare,  // room for two more
    output logic evict_spare,

    // stall events
    output logic array_stall,
    output logic place_stall,

    output stage_t p0
);

  // RESOURCE ACCOUNTING
  // Every pass in flight may still push one MRAM read and one MRAM write (P4) and two events.
  logic mram_read_pushed;
  logic [2:0] inflight_p14;
  logic [2:0] inflight_core;
  logic [NUM_CORES-1:0][2:0] egress_reserved;
  logic [3:0] evict_reserved;
  logic resources_ok;
  logic queues_ok;
  logic event_room;
  logic [NUM_CORES-1:0] egress_room;
  logic evict_room;
  logic replay_room;

  always_comb begin
    inflight_p14 = 3'(p1.pass.valid) + 3'(p2.pass.valid) + 3'(p3.pass.valid) + 3'(p4.pass.valid);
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
    evict_reserved = 4'(p1.evict) + 4'(p2.evict) + 4'(p3.evict) + 4'(p4_evict);
    evict_room = 5'(evict_free_count) >= 5'(evict_reserved) + 5'd1;
    evict_spare = 5'(evict_free_count) >= 5'(evict_reserved) + 5'd2;
    replay_room = 4'(replay_free_count) >= 4'(inflight_core) + 4'd1;
    queues_ok = bank_ready
        && (6'(mram_rd_space) >= 6'(mram_read_pushed) + 6'(inflight_p14) + 6'd1)
        && (6'(mram_wr_space) >= 6'(mram_write_pushed) + 6'(inflight_p14) + 6'd1);
    // A pass in P5 can still push the eviction event of a dropped demotion.
    event_room = 6'(event_free) >= 6'(inflight_p14) * 6'd2 + 6'(p5.pass.valid) + 6'd2;
    resources_ok = queues_ok && event_room;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mram_read_pushed  <= 1'b0;
      mram_write_pushed <= 1'b0;
    end else begin
      mram_read_pushed  <= mram_read_valid;
      mram_write_pushed <= mram_write_valid;
    end
  end

  // TAG ROWS
  // A tag-row write carries the row in the pass data, tags first.
  logic [LINE_W-1:0] tag_wr_row;

  always_comb begin
    tag_wr_row = '0;
    for (int w = 0; w < MRAM_WAYS; w++) tag_wr_row[w*TAG_W+:TAG_W] = tag_wr_tag[w];
    tag_wr_row[MRAM_WAYS*TAG_W+:4*MRAM_WAYS] = {
      tag_wr_retired, tag_wr_poison, tag_wr_dirty, tag_wr_line_valid
    };
  end

  // STEPS AND RETIREMENT
  // One retirement pass runs at a time.
  logic step_busy;
  logic retire_take;
  logic retire_inflight;

  assign step_busy = (p1.pass.valid && p1.pass.source == SOURCE_STEP)
      || (p2.pass.valid && p2.pass.source == SOURCE_STEP)
      || (p3.pass.valid && p3.pass.source == SOURCE_STEP)
      || (p4.pass.valid && p4.pass.source == SOURCE_STEP);

  always_ff @(posedge clk) begin
    if (!rst_n) retire_inflight <= 1'b0;
    else if (retire_take) retire_inflight <= 1'b1;
    else if (p4.pass.valid && p4.pass.source == SOURCE_RETIRE) retire_inflight <= 1'b0;
  end

  // Set helpers take the whole line address and keep only the index bits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SF_SET_W-1:0] sf_set_of(input logic [LINE_ADDR_W-1:0] line);
    return line[2+:SF_SET_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic set_busy(input logic [LINE_ADDR_W-1:0] line, input stage_t s1,
                                    input stage_t s2, input stage_t s3, input stage_t s4,
                                    input stage_t s5);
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
    ) == set) || (s5.pass.valid && sf_set_of(
        s5.pass.line
    ) == set);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ARRAY PORTS
  // Every P4 pass writes its state, age and filter rows into the RAMs picked by set[1:0], and
  // a P4 tag write takes the port of every tag RAM, so a P0 read of those RAMs waits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic port_clash(input logic [LINE_ADDR_W-1:0] line, input stage_t s4,
                                      input logic tag_busy);
    return tag_busy || (s4.pass.valid && line[2+:2] == s4.pass.line[2+:2]);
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
    pass.operand = req.data[2*WORD_W-1:0];
    pass.prefetch = req.prefetch;
    pass.poison = req.poison;
    pass.data = req.data;
    return pass;
  endfunction

  // CANDIDATES
  logic [LINE_ADDR_W-1:0] srsp_line;
  logic mshr_found;
  logic [MSHR_W-1:0] mshr_pick;
  logic [NUM_CORES-1:0] mshr_need;
  logic core_found;
  logic core_held;
  logic core_waiting;
  logic [CORE_W-1:0] core_pick;
  logic [CORE_W-1:0] round_robin;
  logic [LINE_ADDR_W-1:0] retire_line;
  logic [LINE_ADDR_W-1:0] step_line;
  logic [LINE_ADDR_W-1:0] maint_line;
  logic [LINE_ADDR_W-1:0] tag_rd_line;
  logic [LINE_ADDR_W-1:0] tag_wr_line;

  always_comb begin
    if (srsp_head.slot >= 4'(BACKINV_SLOT_BASE)) begin
      srsp_line = backinv[srsp_head.slot[BACKINV_W-1:0]].line;
    end else begin
      srsp_line = mshr[srsp_head.slot[MSHR_W-1:0]].line;
    end

    mshr_found = 1'b0;
    mshr_pick  = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (mshr[m].valid && (mshr[m].phase == MSHR_READY || mshr[m].phase == MSHR_ACK)) begin
        mshr_found = 1'b1;
        mshr_pick  = MSHR_W'(m);
      end
    end
    mshr_need  = (mshr[mshr_pick].target | (NUM_CORES'(1'b1) << mshr[mshr_pick].core))
        & ~mshr[mshr_pick].target_prefetch;

    core_found = 1'b0;
    core_held = 1'b0;
    core_waiting = 1'b0;
    core_pick = '0;
    for (int i = NUM_CORES - 1; i >= 0; i--) begin
      logic [CORE_W-1:0] c;
      logic eligible;
      c = round_robin + CORE_W'(unsigned'(i));
      eligible = head_valid[c] && (egress_room[c] || head[c].prefetch) &&
          !set_busy(head[c].addr[ADDR_W-1:OFFSET_W], p1, p2, p3, p4, p5);
      if (eligible) core_waiting = 1'b1;
      if (eligible && port_clash(head[c].addr[ADDR_W-1:OFFSET_W], p4, tag_port_busy)) begin
        core_held = 1'b1;
      end else if (eligible) begin
        core_found = 1'b1;
        core_pick  = c;
      end
    end
    core_held = core_held && replay_room;
    core_waiting = core_waiting && replay_room;

    // Retirement, step and tag-row passes carry only their set, and their tag bits stay zero.
    // A by-address maintenance operation carries its line.
    retire_line = '0;
    retire_line[2+:SET_W] = retire_set;
    step_line = '0;
    step_line[2+:SET_W] = step_set;
    maint_line = '0;
    maint_line[2+:SET_W] = maint_set;
    if (maint_op == MAINT_CLEAN_ADDR || maint_op == MAINT_CLEAN_INV_ADDR) begin
      maint_line = maint_addr_line;
    end
    tag_rd_line = '0;
    tag_rd_line[2+:SET_W] = tag_rd_set;
    tag_wr_line = '0;
    tag_wr_line[2+:SET_W] = tag_wr_set;
  end

  // SELECTION
  // Snoop responses, MSHR completions, migration steps, retirements, refetch drops, tag rows, steps, replay, then
  // cores in turn.
  // A source whose array read would meet a P4 write waits, and a lower one may go instead.
  logic srsp_ok;
  logic mshr_ok;
  logic retire_ok;
  logic refetch_ok;
  logic replay_ok;
  logic tag_wr_ok;
  logic tag_rd_ok;
  logic step_ok;
  logic maint_ok;
  logic scrub_ok;
  logic migrate_ok;
  logic migrate_clash;
  logic srsp_clash;
  logic mshr_clash;
  logic retire_clash;
  logic refetch_clash;
  logic replay_clash;
  logic tag_wr_clash;
  logic tag_rd_clash;
  logic step_clash;
  logic maint_clash;
  logic scrub_clash;

  always_comb begin
    srsp_ok = srsp_head_valid && !set_busy(srsp_line, p1, p2, p3, p4, p5) &&
        (srsp_head.resp != SRSP_HIT_DIRTY || evict_room);
    mshr_ok = mshr_found && ((mshr_need & ~egress_room) == '0) &&
        !set_busy(mshr[mshr_pick].line, p1, p2, p3, p4, p5);
    retire_ok = retire_valid && !retire_inflight && evict_room &&
        !set_busy(retire_line, p1, p2, p3, p4, p5);
    refetch_ok = refetch_valid && !set_busy(refetch_line, p1, p2, p3, p4, p5);
    // A demotion commit or give-up may write its line back, so it reserves an eviction entry.
    migrate_ok = migrate_valid && !set_busy(migrate_line, p1, p2, p3, p4, p5) &&
        (evict_room || migrate_step.kind == 2'(STEP_READ) || migrate_step.kind == 2'(STEP_SWAP));
    migrate_clash = port_clash(migrate_line, p4, tag_port_busy);
    replay_ok = replay_pick_valid
        && (egress_room[replay_pick_req.core] || replay_pick_req.prefetch)
        && !set_busy(replay_pick_req.addr[ADDR_W-1:OFFSET_W], p1, p2, p3, p4, p5);
    // One step or maintenance operation at a time.
    tag_wr_ok = tag_wr_valid && !set_busy(tag_wr_line, p1, p2, p3, p4, p5);
    tag_rd_ok = tag_rd_valid && !set_busy(tag_rd_line, p1, p2, p3, p4, p5);
    step_ok = step_valid && !step_busy && evict_room && !set_busy(step_line, p1, p2, p3, p4, p5);
    maint_ok = maint_valid && !step_busy && evict_room && !set_busy(maint_line, p1, p2, p3, p4, p5);
    tag_wr_clash = port_clash(tag_wr_line, p4, tag_port_busy);
    tag_rd_clash = port_clash(tag_rd_line, p4, tag_port_busy);
    step_clash = port_clash(step_line, p4, tag_port_busy);
    maint_clash = port_clash(maint_line, p4, tag_port_busy);
    scrub_ok = scrub_valid && !quiesce_req && !set_busy(scrub_line, p1, p2, p3, p4, p5);
    scrub_clash = port_clash(scrub_line, p4, tag_port_busy);
    srsp_clash = port_clash(srsp_line, p4, tag_port_busy);
    mshr_clash = port_clash(mshr[mshr_pick].line, p4, tag_port_busy);
    retire_clash = port_clash(retire_line, p4, tag_port_busy);
    refetch_clash = port_clash(refetch_line, p4, tag_port_busy);
    replay_clash = port_clash(replay_pick_req.addr[ADDR_W-1:OFFSET_W], p4, tag_port_busy);
  end

  // STEP YIELD
  // After a step or maintenance pass, an awake replay request that can go is taken before the
  // next one. A step whose line a waiting request holds commits nothing and runs again, and
  // without the yield it would keep its set busy so the request could never replay.
  logic step_yield;
  logic replay_first;

  always_ff @(posedge clk) begin
    if (!rst_n) step_yield <= 1'b0;
    else if (p0.pass.valid && p0.pass.source == SOURCE_STEP) step_yield <= 1'b1;
    else if (replay_take || !replay_pick_valid) step_yield <= 1'b0;
  end

  assign replay_first = step_yield && replay_ok && !replay_clash;

  always_comb begin
    p0 = '0;
    head_pop = '0;
    srsp_pop = 1'b0;
    replay_take = 1'b0;
    retire_take = 1'b0;
    refetch_take = 1'b0;
    tag_rd_take = 1'b0;
    tag_wr_take = 1'b0;
    scrub_take = 1'b0;
    migrate_take = 1'b0;

    if (resources_ok) begin
      if (srsp_ok && !srsp_clash) begin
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
      end else if (mshr_ok && !mshr_clash) begin
        p0.pass.valid = 1'b1;
        p0.pass.source = SOURCE_MSHR;
        p0.pass.index = 4'(mshr_pick);
        p0.pass.core = mshr[mshr_pick].core;
        p0.pass.opcode = mshr[mshr_pick].opcode;
        p0.pass.line = mshr[mshr_pick].line;
        p0.pass.offset = mshr[mshr_pick].offset;
        p0.pass.amo_op = mshr[mshr_pick].amo_op;
        p0.pass.amo_size64 = mshr[mshr_pick].amo_size64;
        p0.pass.operand = mshr[mshr_pick].operand;
        p0.pass.poison = mshr[mshr_pick].poison;
        p0.pass.data = mshr_buffer[mshr_pick];
        p0.egress = mshr_need;
      end else if (migrate_ok && !migrate_clash) begin
        p0.pass.valid = 1'b1;
        p0.pass.source = SOURCE_MIGRATE;
        p0.pass.core = migrate_core;
        p0.pass.line = migrate_line;
        p0.pass.migrate = migrate_step;
        p0.pass.data = migrate_data;
        p0.evict = migrate_step.kind == 2'(STEP_DEMOTE) || migrate_step.kind == 2'(STEP_GIVE_UP);
        migrate_take = 1'b1;
      end else if (retire_ok && !retire_clash) begin
        p0.pass.valid = 1'b1;
        p0.pass.source = SOURCE_RETIRE;
        p0.pass.index = 4'(SRAM_WAYS) + 4'(retire_way);
        p0.pass.line = retire_line;
        p0.evict = 1'b1;
        retire_take = 1'b1;
      end else if (refetch_ok && !refetch_clash) begin
        p0.pass.valid  = 1'b1;
        p0.pass.source = SOURCE_REFETCH;
        p0.pass.line   = refetch_line;
        refetch_take   = 1'b1;
      end else if (tag_wr_ok && !tag_wr_clash) begin
        p0.pass.valid = 1'b1;
        p0.pass.source = SOURCE_TAG;
        p0.pass.index = 4'd1;
        p0.pass.line = tag_wr_line;
        p0.pass.data = tag_wr_row;
        tag_wr_take = 1'b1;
      end else if (tag_rd_ok && !tag_rd_clash) begin
        p0.pass.valid  = 1'b1;
        p0.pass.source = SOURCE_TAG;
        p0.pass.line   = tag_rd_line;
        tag_rd_take    = 1'b1;
      end else if (step_ok && !step_clash && !replay_first) begin
        p0.pass.valid = 1'b1;
        p0.pass.source = SOURCE_STEP;
        p0.pass.index = 4'(step_way);
        p0.pass.line = step_line;
        p0.pass.step_op = step_op;
        p0.evict = 1'b1;
      end else if (maint_ok && !maint_clash && !replay_first) begin
        p0.pass.valid = 1'b1;
        p0.pass.source = SOURCE_STEP;
        p0.pass.index = 4'(maint_way);
        p0.pass.line = maint_line;
        p0.pass.step_op = maint_op;
        p0.pass.step_maint = 1'b1;
        p0.evict = 1'b1;
      end else if (replay_ok && !replay_clash) begin
        p0.pass = pass_of_request(replay_pick_req, SOURCE_REPLAY, 4'(replay_pick_index));
        p0.egress = replay_pick_req.prefetch ? '0 : NUM_CORES'(1) << replay_pick_req.core;
        replay_take = 1'b1;
      end else if (core_found && replay_room && !quiesce_req) begin
        p0.pass = pass_of_request(head[core_pick], SOURCE_CORE, 4'd0);
        p0.egress = head[core_pick].prefetch ? '0 : NUM_CORES'(1) << core_pick;
        head_pop[core_pick] = 1'b1;
      end else if (scrub_ok && !scrub_clash && !core_found && !core_held) begin
        p0.pass.valid = 1'b1;
        p0.pass.source = SOURCE_SCRUB;
        p0.pass.index = 4'(scrub_way);
        p0.pass.line = scrub_line;
        p0.pass.scrub_exact = scrub_exact;
        scrub_take = 1'b1;
      end
    end
  end

  // STALL EVENTS
  // A cycle counts when no pass entered and a source was held only by an array port or only
  // by the predictor event FIFO.
  always_comb begin
    logic port_held;
    logic waiting;
    port_held = (srsp_ok && srsp_clash) || (mshr_ok && mshr_clash)
        || (migrate_ok && migrate_clash)
        || (retire_ok && retire_clash) || (refetch_ok && refetch_clash)
        || (tag_wr_ok && tag_wr_clash) || (tag_rd_ok && tag_rd_clash)
        || (step_ok && step_clash) || (maint_ok && maint_clash)
        || (replay_ok && replay_clash) || (core_held && !quiesce_req);
    waiting = srsp_ok || mshr_ok || migrate_ok || retire_ok || refetch_ok || tag_wr_ok || tag_rd_ok || step_ok
        || maint_ok || replay_ok || (core_waiting && !quiesce_req);
    array_stall = resources_ok && !p0.pass.valid && port_held;
    place_stall = queues_ok && !event_room && waiting;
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

endmodule
