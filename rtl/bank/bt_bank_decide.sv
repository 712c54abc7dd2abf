// P3 decision of one pass: lookup results, hazards, coherence action, placement and victim.
module bt_bank_decide
  import bt_pkg::*;
  import bt_bank_pkg::*;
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
    input pass_t     pass,
    input bank_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      over_threshold,

    // L2 row
    input logic       [NUM_WAYS-1:0][      TAG_W-1:0] tag,
    input logic       [NUM_WAYS-1:0][SIG_INDEX_W-1:0] sig,
    input logic       [NUM_WAYS-1:0]                  tag_corrected,
    input logic       [NUM_WAYS-1:0]                  tag_uncorrectable,
    input way_state_t [NUM_WAYS-1:0]                  state,
    input logic       [NUM_WAYS-1:0][      WAY_W-1:0] age,
    input logic       [NUM_WAYS-1:0]                  way_held,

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
    output bank_events_t       events
);

  // ADDRESS
  logic [TAG_W-1:0] line_tag;
  logic [SF_TAG_W-1:0] line_sf_tag;
  logic [NUM_CORES-1:0] core_bit;
  logic [SIG_INDEX_W-1:0] request_sig;

  assign line_tag = pass.line[LINE_ADDR_W-1-:TAG_W];
  assign line_sf_tag = pass.line[LINE_ADDR_W-1-:SF_TAG_W];
  assign core_bit = NUM_CORES'(1) << pass.core;
  assign request_sig = {pass.core, pass.pc[7:0] ^ {4'b0, pc_high(pass.pc)}};

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [3:0] pc_high(input logic [PC_W-1:0] pc);
    return pc[11:8];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // L2 LOOKUP
  logic [NUM_WAYS-1:0] way_valid;
  logic [NUM_WAYS-1:0] way_match;
  logic l2_hit;
  logic [WAY_W-1:0] hit_way;
  /* verilator lint_off UNUSEDSIGNAL */
  way_state_t hit_state;
  /* verilator lint_on UNUSEDSIGNAL */
  logic hit_mram;

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      way_valid[w] = state[w].state != MESI_I && !tag_uncorrectable[w];
      way_match[w] = way_valid[w] && tag[w] == line_tag;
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
  typedef enum logic [1:0] {
    REGION_SRAM   = 2'd0,
    REGION_MRAM   = 2'd1,
    REGION_BYPASS = 2'd2
  } region_e;

  logic static_mram;
  region_e preferred;
  region_e region;
  logic [NUM_WAYS-1:0] usable;
  logic [NUM_WAYS-1:0] candidates;
  logic victim_found;
  logic [WAY_W-1:0] victim_way;
  logic victim_valid;
  logic victim_dirty;

  always_comb begin
    logic [SRAM_WAYS-1:0] sram_usable;
    logic [MRAM_WAYS-1:0] mram_usable;
    logic [NUM_WAYS-1:0] invalid_candidates;
    logic [1:0] lowest;
    logic [NUM_WAYS-1:0] lowest_candidates;
    logic [WAY_W-1:0] oldest_age;

    static_mram = pass.opcode == REQ_READ_SHARED
        || (pass.opcode == REQ_CLEAN_UNIQUE && !listed) || pass.prefetch;
    if (cfg.place_learned && decision.valid) begin
      if (decision.dead && bypass_count != 4'hf) begin
        preferred = REGION_BYPASS;
      end else begin
        preferred = decision.mram ? REGION_MRAM : REGION_SRAM;
      end
    end else begin
      preferred = static_mram ? REGION_MRAM : REGION_SRAM;
    end
    if (preferred == REGION_MRAM && over_threshold) preferred = REGION_SRAM;

    for (int w = 0; w < SRAM_WAYS; w++) begin
      sram_usable[w] = cfg.sram_way_mask[pass.core][w] && !state[w].retired;
    end
    for (int w = 0; w < MRAM_WAYS; w++) begin
      mram_usable[w] = cfg.mram_way_mask[pass.core][w] && !state[SRAM_WAYS+w].retired;
    end

    // A region with no usable way falls back to the other one, then to bypass.
    region = preferred;
    if (preferred == REGION_SRAM && sram_usable == '0) begin
      region = (mram_usable != '0) ? REGION_MRAM : REGION_BYPASS;
    end else if (preferred == REGION_MRAM && mram_usable == '0) begin
      region = (sram_usable != '0) ? REGION_SRAM : REGION_BYPASS;
    end

    case (region)
      REGION_SRAM: usable = {{MRAM_WAYS{1'b0}}, sram_usable};
      REGION_MRAM: usable = {mram_usable, {SRAM_WAYS{1'b0}}};
      default: usable = '0;
    endcase
    candidates = usable & ~way_held;

    // Invalid ways first, then the oldest of the ways with the lowest frequency.
    invalid_candidates = candidates & ~way_valid;
    lowest = 2'd3;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (candidates[w] && state[w].frequency < lowest) lowest = state[w].frequency;
    end
    for (int w = 0; w < NUM_WAYS; w++) begin
      lowest_candidates[w] = candidates[w] && state[w].frequency == lowest;
    end
    victim_found = candidates != '0;
    victim_way   = '0;
    oldest_age   = '0;
    if (invalid_candidates != '0) begin
      for (int w = NUM_WAYS - 1; w >= 0; w--) if (invalid_candidates[w]) victim_way = WAY_W'(w);
    end else begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        if (lowest_candidates[w] && (age[w] >= oldest_age)) begin
          oldest_age = age[w];
          victim_way = WAY_W'(w);
        end
      end
    end
    victim_valid = way_valid[victim_way];
    victim_dirty = victim_valid && state[victim_way].dirty;
  end

  // ROW HELPERS
  function automatic logic [NUM_WAYS-1:0][WAY_W-1:0] touch(
      input logic [NUM_WAYS-1:0][WAY_W-1:0] ages, input logic [WAY_W-1:0] way);
    logic [NUM_WAYS-1:0][WAY_W-1:0] result;
    logic way_mram;
    result   = ages;
    way_mram = way >= WAY_W'(SRAM_WAYS);
    for (int w = 0; w < NUM_WAYS; w++) begin
      if ((w >= SRAM_WAYS) == way_mram && ages[w] < ages[way]) result[w] = ages[w] + WAY_W'(1);
    end
    result[way] = '0;
    return result;
  endfunction

  function automatic mesi_e state_from_filter(input logic valid, input logic excl,
                                              input logic [NUM_CORES-1:0] holders);
    if (!valid || holders == '0) return MESI_E;
    if (excl) return MESI_M;
    return MESI_S;
  endfunction

  function automatic core_msg_t response(input rsp_op_e op, input logic [REQ_ID_W-1:0] id,
                                         input grant_e grant, input logic error);
    core_msg_t msg;
    msg = '0;
    msg.rsp_op = op;
    msg.id = id;
    msg.grant = grant;
    msg.error = error;
    return msg;
  endfunction

  function automatic core_msg_t snoop(input snp_op_e op, input logic [SNP_SLOT_W-1:0] slot,
                                      input logic [LINE_ADDR_W-1:0] line);
    core_msg_t msg;
    msg = '0;
    msg.is_snoop = 1'b1;
    msg.snp_op = op;
    msg.snp_slot = slot;
    msg.line_addr = line;
    return msg;
  endfunction

  // DECISION
  logic ok;
  logic [NUM_CORES-1:0] snoop_mask;
  snp_op_e snoop_op;
  logic [SNP_SLOT_W-1:0] snoop_slot;
  egress_alloc_t [NUM_CORES-1:0] reply;
  logic [NUM_CORES-1:0] bi_mask;
  logic [BACKINV_W-1:0] bi_index;
  logic bi_free_found;
  logic [MSHR_W-1:0] mshr_index;
  logic mshr_free_found;
  logic [MSHR_W-1:0] match_index;
  logic [REPLAY_W-1:0] replay_block;
  logic replay_blocked;
  logic [BACKINV_W-1:0] backinv_index;
  /* verilator lint_off UNUSEDSIGNAL */
  mshr_t match_entry;
  mshr_t current;
  /* verilator lint_on UNUSEDSIGNAL */
  logic filter_touched;
  logic [SF_WAY_W-1:0] filter_way;
  logic [LINE_W-1:0] unused_data;

  // Picks the read of the line in its L2 way for a reply.
  function automatic data_source_e hit_source(input logic mram);
    return mram ? DATA_MRAM : DATA_SRAM;
  endfunction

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

  always_comb begin
    mshr_t alloc;
    logic need_filter_entry;
    logic need_mshr;
    logic read_hit;
    logic allocate;
    logic do_victim;
    logic [NUM_CORES-1:0] demand;
    logic single;
    grant_e grant;
    logic [NUM_CORES-1:0] holders_after;
    logic last;
    logic wants_data;
    logic taken;
    logic dirty_data;

    // defaults: rewrite the row as read, corrected
    commit = 1'b1;
    wait_replay = 1'b0;
    blocker = '0;
    new_state = state;
    new_age = age;
    tag_write = tag_corrected | tag_uncorrectable;
    new_tag = tag;
    new_sig = sig;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (tag_uncorrectable[w]) begin
        new_state[w] = '0;
        new_tag[w]   = '0;
        new_sig[w]   = '0;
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
    mram_tag = {1'b0, pass.core, egress_next_slot[pass.core]};
    event_push = '0;
    event_data = '0;
    bypass_tick = 1'b0;
    events = '0;
    events.tag_read = pass.valid;
    ok = 1'b1;
    filter_touched = 1'b0;
    filter_way = sf_hit_way;
    unused_data = pass.data;

    alloc = '0;
    alloc.valid = 1'b1;
    alloc.opcode = pass.opcode;
    alloc.line = pass.line;
    alloc.core = pass.core;
    alloc.target = core_bit;
    alloc.target_prefetch = pass.prefetch ? core_bit : '0;
    alloc.target_id[pass.core] = pass.id;
    alloc.sig = request_sig;
    alloc.hold_sf = sf_hit;
    alloc.sf_way = sf_hit_way;
    alloc.hold_way = l2_hit;
    alloc.way = hit_way;

    need_filter_entry = 1'b0;
    need_mshr = 1'b0;
    read_hit = 1'b0;
    allocate = 1'b0;
    do_victim = 1'b0;
    demand = '0;
    single = 1'b0;
    grant = GRANT_I;
    holders_after = '0;
    last = 1'b0;
    wants_data = 1'b0;
    taken = 1'b0;
    dirty_data = 1'b0;

    if (pass.valid) begin
      case (pass.source)
        // ---------------------------------------------------------------- SNOOP RESPONSES
        SOURCE_SNOOP_RSP: begin
          dirty_data = pass.snoop_rsp == SRSP_HIT_DIRTY;
          if (dirty_data) begin
            if (l2_hit) begin
              new_state[hit_way].dirty  = 1'b1;
              new_state[hit_way].poison = pass.poison;
              if (hit_mram) begin
                mram_write = 1'b1;
              end else begin
                sram_valid = 1'b1;
                sram_write = 1'b1;
              end
            end else begin
              // Snoop data never allocates, so it goes to memory.
              evict_alloc.valid  = 1'b1;
              evict_alloc.source = DATA_NONE;
            end
          end

          if (pass.index < 4'(BACKINV_SLOT_BASE)) begin
            snoop_op = (current.opcode == REQ_READ_SHARED) ? SNP_SHARED
                : (current.opcode == REQ_CLEAN_SHARED) ? SNP_CLEAN : SNP_INVALID;
            if (sf_hit) begin
              if (snoop_op == SNP_INVALID || pass.snoop_rsp == SRSP_MISS) begin
                new_sf_presence[sf_hit_way][pass.core] = 1'b0;
              end
              new_sf_exclusive[sf_hit_way] = 1'b0;
            end
            holders_after = sf_hit ? new_sf_presence[sf_hit_way] : '0;
            last = current.snoop_pending == core_bit;
            wants_data = current.opcode == REQ_READ_SHARED || current.opcode == REQ_READ_UNIQUE
                || (current.opcode == REQ_CLEAN_UNIQUE && current.with_data);
            mshr_cmd.cmd = MSHR_CMD_SNOOP_DONE;
            mshr_cmd.index = pass.index[MSHR_W-1:0];
            mshr_cmd.core = pass.core;
            mshr_cmd.data_valid = dirty_data;
            mshr_cmd.poison = pass.poison;
            mshr_cmd.write_wait = dirty_data && !l2_hit;
            mshr_cmd.write_seq = next_write_seq;
            mshr_cmd.phase = !last ? MSHR_SNOOP
                : (wants_data && !l2_hit && !current.has_data && !dirty_data) ? MSHR_READ
                : MSHR_READY;
            if (l2_hit) begin
              new_state[hit_way].state = state_from_filter(
                  sf_hit && new_sf_valid[sf_hit_way], new_sf_exclusive[sf_hit_way], holders_after);
            end
          end else begin
            backinv_done = 1'b1;
            if (l2_hit && backinv[pass.index[BACKINV_W-1:0]].pending == core_bit) begin
              new_state[hit_way].state = MESI_E;
            end
          end
        end

        // ---------------------------------------------------------------- MSHR COMPLETIONS
        SOURCE_MSHR: begin
          if (current.phase == MSHR_ACK) begin
            reply[pass.core].valid = 1'b1;
            reply[pass.core].msg = response(RSP_ACK, current.target_id[pass.core], GRANT_I, 1'b0);
            mshr_cmd.cmd = MSHR_CMD_FREE;
            mshr_cmd.index = pass.index[MSHR_W-1:0];
          end else begin
            mshr_cmd.cmd = MSHR_CMD_FREE;
            mshr_cmd.index = pass.index[MSHR_W-1:0];
            demand = current.target & ~current.target_prefetch;
            single = demand == core_bit || (demand != '0 && (demand & (demand - 1'b1)) == '0);
            allocate = current.allocate && !l2_hit;

            case (current.opcode)
              REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE: begin
                if (current.opcode == REQ_CLEAN_UNIQUE && !current.with_data) begin
                  grant = GRANT_E;
                  reply[pass.core].valid = 1'b1;
                  reply[pass.core].msg =
                      response(RSP_ACK, current.target_id[pass.core], GRANT_E, 1'b0);
                end else begin
                  if (current.opcode == REQ_READ_SHARED) begin
                    grant = (single && (presence & ~demand) == '0) ? GRANT_E : GRANT_S;
                  end else begin
                    grant = GRANT_E;
                  end
                  for (int c = 0; c < NUM_CORES; c++) begin
                    if (current.target[c]) begin
                      reply[c].valid = 1'b1;
                      if (current.target_prefetch[c]) begin
                        reply[c].msg = response(RSP_ACK, current.target_id[c], GRANT_I, 1'b0);
                      end else begin
                        reply[c].msg = response(RSP_DATA, current.target_id[c], grant, 1'b0);
                        reply[c].msg.data = pass.data;
                        reply[c].msg.poison = pass.poison;
                        if (l2_hit) begin
                          reply[c].source = hit_source(hit_mram);
                          read_hit = 1'b1;
                        end
                      end
                    end
                  end
                end
                if (demand != '0 && sf_hit) begin
                  if (current.opcode == REQ_READ_SHARED) begin
                    new_sf_presence[sf_hit_way] = presence | demand;
                  end else begin
                    new_sf_presence[sf_hit_way] = core_bit;
                  end
                  new_sf_exclusive[sf_hit_way] = grant == GRANT_E;
                end
                holders_after = sf_hit ? new_sf_presence[sf_hit_way] : '0;
                if (allocate) begin
                  new_state[current.way] = '0;
                  new_state[current.way].state =
                      state_from_filter(sf_hit, new_sf_exclusive[sf_hit_way], holders_after);
                  new_state[current.way].poison = pass.poison;
                  new_state[current.way].prefetch = demand == '0;
                end else if (l2_hit) begin
                  new_state[hit_way].state =
                      state_from_filter(sf_hit, new_sf_exclusive[sf_hit_way], holders_after);
                end
              end

              REQ_WRITE_BACK: begin
                if (allocate) begin
                  new_state[current.way] = '0;
                  new_state[current.way].state = MESI_E;
                  new_state[current.way].dirty = 1'b1;
                  new_state[current.way].poison = pass.poison;
                end
              end

              REQ_CLEAN_SHARED, REQ_CLEAN_INVALID: begin
                if (l2_hit && hit_state.dirty) begin
                  if (!evict_spare) begin
                    ok = 1'b0;
                  end
                  evict_alloc.valid = 1'b1;
                  evict_alloc.source = hit_source(hit_mram);
                  mram_tag = {1'b1, 1'b0, evict_next_index};
                  read_hit = 1'b1;
                  new_state[hit_way].dirty = 1'b0;
                end
                if (current.opcode == REQ_CLEAN_INVALID) begin
                  if (l2_hit) new_state[hit_way] = '0;
                  if (sf_hit) new_sf_valid[sf_hit_way] = 1'b0;
                end else if (l2_hit) begin
                  new_state[hit_way].state = state_from_filter(sf_hit, exclusive, presence);
                end
                if ((l2_hit && hit_state.dirty) || current.write_wait) begin
                  mshr_cmd.cmd = MSHR_CMD_PHASE;
                  mshr_cmd.phase = MSHR_DRAIN;
                  mshr_cmd.write_wait = l2_hit && hit_state.dirty;
                  mshr_cmd.write_seq = next_write_seq;
                end else begin
                  reply[pass.core].valid = 1'b1;
                  reply[pass.core].msg =
                      response(RSP_ACK, current.target_id[pass.core], GRANT_I, 1'b0);
                end
              end

              default: begin
                reply[pass.core].valid = 1'b1;
                reply[pass.core].msg =
                    response(RSP_ACK, current.target_id[pass.core], GRANT_I, 1'b1);
              end
            endcase

            if (allocate) begin
              tag_write[current.way] = 1'b1;
              new_tag[current.way] = line_tag;
              new_sig[current.way] = current.sig;
              new_age = touch(age, current.way);
              if (current.way >= WAY_W'(SRAM_WAYS)) begin
                mram_write = 1'b1;
                mram_full  = 1'b1;
                mram_way   = MRAM_WAY_W'(current.way - WAY_W'(SRAM_WAYS));
              end else begin
                sram_valid = 1'b1;
                sram_write = 1'b1;
                sram_way   = current.way[1:0];
              end
            end
          end
        end

        // ---------------------------------------------------------------- REQUESTS
        default: begin
          // Malformed requests and atomics are answered with an error and change nothing.
          if (pass.opcode[3] || pass.opcode == REQ_ATOMIC) begin
            reply[pass.core].valid = 1'b1;
            reply[pass.core].msg   = response(RSP_ACK, pass.id, GRANT_I, 1'b1);
          end else if (replay_blocked) begin
            ok = 1'b0;
            blocker = '{kind: BLOCK_REPLAY, id: WRITE_SEQ_W'(replay_block)};
          end else if (mshr_match != '0) begin
            if (pass.opcode == REQ_READ_SHARED && match_entry.opcode == REQ_READ_SHARED
                && !match_entry.target[pass.core]
                && (match_entry.phase == MSHR_READ || match_entry.phase == MSHR_FETCH
                    || match_entry.phase == MSHR_READY)
                && (pass.prefetch || match_entry.hold_sf)) begin
              mshr_cmd.cmd = MSHR_CMD_MERGE;
              mshr_cmd.index = match_index;
              mshr_cmd.core = pass.core;
              mshr_cmd.id = pass.id;
              mshr_cmd.prefetch = pass.prefetch;
            end else if (pass.prefetch) begin
              reply[pass.core].valid = 1'b1;
              reply[pass.core].msg   = response(RSP_ACK, pass.id, GRANT_I, 1'b0);
            end else begin
              ok = 1'b0;
              blocker = '{kind: BLOCK_MSHR, id: WRITE_SEQ_W'(match_index)};
            end
          end else if (backinv_match != '0) begin
            ok = 1'b0;
            blocker = '{kind: BLOCK_BACKINV, id: WRITE_SEQ_W'(backinv_index)};
          end else if (write_match) begin
            ok = 1'b0;
            blocker = '{kind: BLOCK_WRITE, id: write_match_seq};
          end else begin
            case (pass.opcode)
              REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE: begin
                if (pass.opcode == REQ_READ_SHARED && pass.prefetch) begin
                  if (l2_hit || sf_hit) begin
                    reply[pass.core].valid = 1'b1;
                    reply[pass.core].msg   = response(RSP_ACK, pass.id, GRANT_I, 1'b0);
                  end else begin
                    need_mshr = 1'b1;
                    do_victim = 1'b1;
                    alloc.phase = MSHR_READ;
                    alloc.hold_sf = 1'b0;
                  end
                end else if (pass.opcode == REQ_CLEAN_UNIQUE && listed) begin
                  if (others != '0) begin
                    need_mshr = 1'b1;
                    alloc.phase = MSHR_SNOOP;
                    alloc.snoop_pending = others;
                    snoop_mask = others;
                    snoop_op = SNP_INVALID;
                  end else begin
                    reply[pass.core].valid = 1'b1;
                    reply[pass.core].msg = response(RSP_ACK, pass.id, GRANT_E, 1'b0);
                    new_sf_presence[sf_hit_way] = core_bit;
                    new_sf_exclusive[sf_hit_way] = 1'b1;
                    if (l2_hit) new_state[hit_way].state = MESI_M;
                  end
                end else begin
                  alloc.with_data = pass.opcode == REQ_CLEAN_UNIQUE;
                  events.demand_miss = !l2_hit;
                  // access training
                  event_push[0] = 1'b1;
                  event_data[0].sig_index = l2_hit ? sig[hit_way] : request_sig;
                  event_data[0].is_write = pass.opcode != REQ_READ_SHARED;
                  event_data[0].reuse = (!l2_hit || hit_state.prefetch) ? REUSE_LONG
                      : hit_mram ? REUSE_MEDIUM : REUSE_SHORT;
                  if (pass.opcode == REQ_READ_SHARED && exclusive && others != '0) begin
                    need_mshr = 1'b1;
                    alloc.phase = MSHR_SNOOP;
                    alloc.snoop_pending = others;
                    snoop_mask = others;
                    snoop_op = SNP_SHARED;
                    do_victim = !l2_hit;
                  end else if (pass.opcode != REQ_READ_SHARED && others != '0) begin
                    need_mshr = 1'b1;
                    alloc.phase = MSHR_SNOOP;
                    alloc.snoop_pending = others;
                    snoop_mask = others;
                    snoop_op = SNP_INVALID;
                    do_victim = !l2_hit;
                  end else if (l2_hit) begin
                    need_filter_entry = !sf_hit;
                    grant = (pass.opcode == REQ_READ_SHARED && others != '0) ? GRANT_S : GRANT_E;
                    reply[pass.core].valid = 1'b1;
                    reply[pass.core].msg = response(RSP_DATA, pass.id, grant, 1'b0);
                    reply[pass.core].source = hit_source(hit_mram);
                    read_hit = 1'b1;
                    filter_touched = 1'b1;
                    new_state[hit_way].state = grant == GRANT_E ? MESI_M : MESI_S;
                    new_state[hit_way].reused = 1'b1;
                    new_state[hit_way].prefetch = 1'b0;
                    if (hit_state.frequency == 2'd3) begin
                      for (int w = 0; w < NUM_WAYS; w++) begin
                        if ((w >= SRAM_WAYS) == hit_mram) begin
                          new_state[w].frequency = state[w].frequency >> 1;
                        end
                      end
                      new_state[hit_way].frequency = 2'd2;
                    end else begin
                      new_state[hit_way].frequency = hit_state.frequency + 2'd1;
                    end
                    new_age = touch(age, hit_way);
                    events.read_hit_sram = pass.opcode == REQ_READ_SHARED && !hit_mram;
                    events.read_hit_mram = pass.opcode == REQ_READ_SHARED && hit_mram;
                    events.write_hit_sram = pass.opcode != REQ_READ_SHARED && !hit_mram;
                    events.write_hit_mram = pass.opcode != REQ_READ_SHARED && hit_mram;
                  end else begin
                    need_mshr = 1'b1;
                    need_filter_entry = !sf_hit;
                    alloc.phase = MSHR_READ;
                    alloc.hold_sf = 1'b1;
                    do_victim = 1'b1;
                  end
                end
              end

              REQ_WRITE_BACK: begin
                taken = exclusive && presence == core_bit;
                reply[pass.core].valid = 1'b1;
                reply[pass.core].msg = response(RSP_ACK, pass.id, GRANT_I, 1'b0);
                events.write_back = 1'b1;
                // The writer's copy is gone even when its data is not taken.
                if (listed) begin
                  new_sf_presence[sf_hit_way][pass.core] = 1'b0;
                  new_sf_exclusive[sf_hit_way] = 1'b0;
                  if (others == '0) new_sf_valid[sf_hit_way] = 1'b0;
                  if (l2_hit) new_state[hit_way].state = state_from_filter(1'b1, 1'b0, others);
                end
                if (taken) begin
                  event_push[0] = 1'b1;
                  event_data[0].sig_index = l2_hit ? sig[hit_way] : request_sig;
                  event_data[0].is_write = 1'b1;
                  event_data[0].reuse = (!l2_hit || hit_state.prefetch) ? REUSE_LONG
                      : hit_mram ? REUSE_MEDIUM : REUSE_SHORT;
                  if (l2_hit) begin
                    new_state[hit_way].dirty = 1'b1;
                    new_state[hit_way].poison = pass.poison;
                    new_state[hit_way].reused = 1'b1;
                    new_state[hit_way].prefetch = 1'b0;
                    new_age = touch(age, hit_way);
                    if (hit_mram) begin
                      mram_write = 1'b1;
                    end else begin
                      sram_valid = 1'b1;
                      sram_write = 1'b1;
                    end
                  end else begin
                    if (region == REGION_BYPASS) begin
                      if (!evict_spare) begin
                        ok = 1'b0;
                        blocker.kind = BLOCK_ANY_EVICT;
                      end
                      evict_alloc.valid  = 1'b1;
                      evict_alloc.source = DATA_NONE;
                    end else begin
                      need_mshr = 1'b1;
                      do_victim = 1'b1;
                      alloc.phase = MSHR_READY;
                      alloc.target = '0;
                      alloc.hold_sf = 1'b0;
                      alloc.has_data = 1'b1;
                      alloc.poison = pass.poison;
                    end
                  end
                end
              end

              REQ_EVICT: begin
                reply[pass.core].valid = 1'b1;
                reply[pass.core].msg   = response(RSP_ACK, pass.id, GRANT_I, 1'b0);
                if (listed) begin
                  new_sf_presence[sf_hit_way][pass.core] = 1'b0;
                  new_sf_exclusive[sf_hit_way] = 1'b0;
                  if (others == '0) new_sf_valid[sf_hit_way] = 1'b0;
                  if (l2_hit) new_state[hit_way].state = state_from_filter(1'b1, 1'b0, others);
                end
              end

              REQ_CLEAN_SHARED: begin
                if (exclusive) begin
                  need_mshr = 1'b1;
                  alloc.phase = MSHR_SNOOP;
                  alloc.snoop_pending = presence;
                  snoop_mask = presence;
                  snoop_op = SNP_CLEAN;
                end else if (l2_hit && hit_state.dirty) begin
                  need_mshr = 1'b1;
                  alloc.phase = MSHR_DRAIN;
                  alloc.write_wait = 1'b1;
                  alloc.write_seq = next_write_seq;
                  alloc.hold_way = 1'b0;
                  if (!evict_spare) begin
                    ok = 1'b0;
                    blocker.kind = BLOCK_ANY_EVICT;
                  end
                  evict_alloc.valid = 1'b1;
                  evict_alloc.source = hit_source(hit_mram);
                  mram_tag = {1'b1, 1'b0, evict_next_index};
                  read_hit = 1'b1;
                  new_state[hit_way].dirty = 1'b0;
                end else begin
                  reply[pass.core].valid = 1'b1;
                  reply[pass.core].msg   = response(RSP_ACK, pass.id, GRANT_I, 1'b0);
                end
              end

              REQ_CLEAN_INVALID: begin
                if (presence != '0) begin
                  need_mshr = 1'b1;
                  alloc.phase = MSHR_SNOOP;
                  alloc.snoop_pending = presence;
                  snoop_mask = presence;
                  snoop_op = SNP_INVALID;
                end else begin
                  if (sf_hit) new_sf_valid[sf_hit_way] = 1'b0;
                  if (l2_hit) new_state[hit_way] = '0;
                  if (l2_hit && hit_state.dirty) begin
                    need_mshr = 1'b1;
                    alloc.phase = MSHR_DRAIN;
                    alloc.write_wait = 1'b1;
                    alloc.write_seq = next_write_seq;
                    alloc.hold_way = 1'b0;
                    alloc.hold_sf = 1'b0;
                    if (!evict_spare) begin
                      ok = 1'b0;
                      blocker.kind = BLOCK_ANY_EVICT;
                    end
                    evict_alloc.valid = 1'b1;
                    evict_alloc.source = hit_source(hit_mram);
                    mram_tag = {1'b1, 1'b0, evict_next_index};
                    read_hit = 1'b1;
                  end else begin
                    reply[pass.core].valid = 1'b1;
                    reply[pass.core].msg   = response(RSP_ACK, pass.id, GRANT_I, 1'b0);
                  end
                end
              end

              default: ;
            endcase

            // MSHR
            if (need_mshr && !mshr_free_found) begin
              ok = 1'b0;
              blocker.kind = BLOCK_ANY_MSHR;
            end

            // PLACEMENT AND VICTIM
            if (do_victim && region != REGION_BYPASS) begin
              if (!victim_found) begin
                ok = 1'b0;
                blocker.kind = BLOCK_ANY_MSHR;
              end
              allocate = 1'b1;
              alloc.allocate = 1'b1;
              alloc.hold_way = 1'b1;
              alloc.way = victim_way;
              if (victim_valid) begin
                new_state[victim_way] = '0;
                new_state[victim_way].retired = state[victim_way].retired;
                event_push[1] = 1'b1;
                event_data[1].sig_index = sig[victim_way];
                event_data[1].eviction = 1'b1;
                event_data[1].reused = state[victim_way].reused;
                if (victim_dirty) begin
                  if (!evict_spare) begin
                    ok = 1'b0;
                    blocker.kind = BLOCK_ANY_EVICT;
                  end
                  evict_alloc.valid = 1'b1;
                  evict_alloc.line = line_of({tag[victim_way], pass.line[2+:SET_W]}, BANK_W'(BANK));
                  evict_alloc.poison = state[victim_way].poison;
                  evict_alloc.source = victim_way >= WAY_W'(SRAM_WAYS) ? DATA_MRAM : DATA_SRAM;
                  mram_tag = {1'b1, 1'b0, evict_next_index};
                  if (victim_way >= WAY_W'(SRAM_WAYS)) begin
                    mram_read = 1'b1;
                    mram_way  = MRAM_WAY_W'(victim_way - WAY_W'(SRAM_WAYS));
                  end else begin
                    sram_valid = 1'b1;
                    sram_way   = victim_way[1:0];
                  end
                end
              end
            end
            if (do_victim && region == REGION_BYPASS) begin
              events.bypass = 1'b1;
            end
            bypass_tick = do_victim && cfg.place_learned && decision.valid && decision.dead;

            // SNOOP-FILTER ENTRY
            // A full set evicts an entry that no transaction holds and back-invalidates its holders.
            if (need_filter_entry) begin
              filter_way = sf_free_found ? sf_free_way : sf_victim_way;
              if (!sf_free_found && !sf_victim_found) begin
                ok = 1'b0;
                blocker.kind = BLOCK_ANY_MSHR;
              end
              if (!sf_free_found && sf_valid[sf_victim_way]
                  && sf_presence[sf_victim_way] != '0) begin
                if (!bi_free_found) begin
                  ok = 1'b0;
                  blocker.kind = BLOCK_ANY_BACKINV;
                end
                backinv_alloc = 1'b1;
                backinv_alloc_line =
                    line_of({sf_tag[sf_victim_way], pass.line[2+:SF_SET_W]}, BANK_W'(BANK));
                backinv_alloc_pending = sf_presence[sf_victim_way];
                bi_mask = sf_presence[sf_victim_way];
                events.back_invalidation = 1'b1;
              end
              new_sf_valid[filter_way] = 1'b1;
              new_sf_tag[filter_way] = line_sf_tag;
              new_sf_presence[filter_way] = '0;
              new_sf_exclusive[filter_way] = 1'b0;
              alloc.hold_sf = 1'b1;
              alloc.sf_way = filter_way;
            end
            if (filter_touched) begin
              if (pass.opcode == REQ_READ_SHARED) begin
                new_sf_presence[filter_way] = new_sf_presence[filter_way] | core_bit;
              end else begin
                new_sf_presence[filter_way] = core_bit;
              end
              new_sf_exclusive[filter_way] = grant == GRANT_E;
            end

            if (need_mshr) begin
              mshr_cmd.cmd   = MSHR_CMD_ALLOC;
              mshr_cmd.index = mshr_index;
              mshr_cmd.entry = alloc;
            end
          end

          // READ OF THE HIT LINE
          if (read_hit) begin
            if (hit_mram) begin
              mram_read = 1'b1;
              mram_way  = MRAM_WAY_W'(hit_way - WAY_W'(SRAM_WAYS));
            end else begin
              sram_valid = 1'b1;
              sram_way   = hit_way[1:0];
            end
          end
        end
      endcase
    end

    if (pass.source == SOURCE_MSHR && read_hit) begin
      if (hit_mram) begin
        mram_read = 1'b1;
        mram_way  = MRAM_WAY_W'(hit_way - WAY_W'(SRAM_WAYS));
      end else begin
        sram_valid = 1'b1;
        sram_way   = hit_way[1:0];
      end
    end

    // SNOOPS
    // Every snoop target needs two free entries, so that a P0 reservation in the same cycle fits.
    snoop_slot = (pass.source == SOURCE_MSHR || pass.source == SOURCE_SNOOP_RSP) ? pass.index
        : SNP_SLOT_W'(mshr_index);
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
        snoop_alloc.msg = snoop(SNP_INVALID, SNP_SLOT_W'(BACKINV_SLOT_BASE) + SNP_SLOT_W'(bi_index),
                                backinv_alloc_line);
      end
      egress_first[c]  = reply[c].valid ? reply[c] : snoop_alloc;
      egress_second[c] = reply[c].valid ? snoop_alloc : '0;
    end
    events.snoop_sent = |snoop_mask || |bi_mask;

    // OUTCOME
    // A request that cannot finish waits in the replay buffer, and a completion that cannot
    // finish stays ready and runs again. Either way nothing of the pass is kept.
    if (!ok) begin
      commit = 1'b0;
      wait_replay = pass.source == SOURCE_CORE || pass.source == SOURCE_REPLAY;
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
    if (!pass.valid) begin
      commit = 1'b0;
      events.tag_read = 1'b0;
    end
    events.mem_write = evict_alloc.valid;
    events.mram_write = mram_write;
    events.tag_write = |tag_write;
    events.ecc_corrected = pass.valid && |tag_corrected;
    events.ecc_uncorrectable = pass.valid && |tag_uncorrectable;
  end

endmodule
