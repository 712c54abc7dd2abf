// P3 outcome of a pass: the result of its flow, write counts, snoops and the commit or replay.
module bt_bank_outcome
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
    // Records arrive whole, and the outcome reads only the fields it needs.
    /* verilator lint_off UNUSEDSIGNAL */
    input pass_t                  pass,
    input bank_cfg_t              cfg,
    input mshr_t                  current,
    input way_state_t             hit_state,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   over_threshold,
    input logic       [TAG_W-1:0] line_tag,
    input logic       [WAY_W-1:0] pass_way,

    // L2 row and its lookup
    input logic       [NUM_WAYS-1:0][      TAG_W-1:0] tag,
    input logic       [NUM_WAYS-1:0][SIG_INDEX_W-1:0] sig,
    input logic       [NUM_WAYS-1:0]                  tag_corrected,
    input logic       [NUM_WAYS-1:0]                  tag_uncorrectable,
    input way_state_t [NUM_WAYS-1:0]                  state,
    input way_state_t [NUM_WAYS-1:0]                  row_state,
    input logic       [NUM_WAYS-1:0][      WAY_W-1:0] age,
    input logic       [NUM_WAYS-1:0]                  way_valid,
    input logic       [NUM_WAYS-1:0]                  way_held,
    input logic                                       l2_hit,
    input logic       [   WAY_W-1:0]                  hit_way,
    input logic                                       hit_mram,
    input logic                                       partner_choice,
    input logic                                       victim_found,
    input logic       [   WAY_W-1:0]                  victim_way,
    input logic                                       victim_valid,
    input logic                                       step_busy,
    input logic                                       scrub_found,
    input logic       [   WAY_W-1:0]                  scrub_way,

    // snoop-filter row
    input logic [ SF_WAYS-1:0]                sf_valid,
    input logic [ SF_WAYS-1:0]                sf_exclusive,
    input logic [ SF_WAYS-1:0][NUM_CORES-1:0] sf_presence,
    input logic [ SF_WAYS-1:0][ SF_TAG_W-1:0] sf_tag,
    input logic [SF_WAY_W-1:0]                sf_hit_way,

    // address matches and resources
    input logic [          MSHRS-1:0]                    mshr_match,
    input logic                                          write_match,
    input logic [BACKINV_ENTRIES-1:0]                    backinv_match,
    input logic [MIGRATE_BUFFERS-1:0]                    migrate_set,
    input logic [         MSHR_W-1:0]                    mshr_index,
    input logic                                          mshr_free_found,
    input logic [      BACKINV_W-1:0]                    bi_index,
    input logic [      NUM_CORES-1:0]                    egress_spare,
    input logic [      NUM_CORES-1:0][EGRESS_SLOT_W-1:0] egress_next_slot,

    // flow results
    bt_bank_flow_if.outcome results,

    // outcome
    output logic     commit,
    output logic     wait_replay,
    output blocker_t blocker,

    // migration
    output migrate_req_t       migrate_req,
    output logic         [1:0] migrate_result,
    output logic               cold_write,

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
    output logic                            backinv_alloc_clean,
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
    output logic               refetch_ok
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
          ok = results.c_ok;
          new_state = results.c_state;
          new_age = results.c_age;
          if (results.c_fill) begin
            tag_write[current.way] = 1'b1;
            new_tag[current.way]   = line_tag;
            new_sig[current.way]   = current.sig;
          end
          new_sf_valid = results.c_sf_valid;
          new_sf_exclusive = results.c_sf_exclusive;
          new_sf_presence = results.c_sf_presence;
          mshr_cmd = results.c_mshr_cmd;
          evict_alloc.valid = results.c_evict_valid;
          evict_alloc.source = results.c_evict_source;
          if (results.c_evict_source != DATA_NONE) evict_alloc.poison = hit_state.poison;
          backinv_done = results.c_backinv_done;
          reply = results.c_reply;
          sram_valid = results.c_sram_valid;
          sram_write = results.c_sram_write;
          sram_way = results.c_sram_way;
          mram_read = results.c_mram_read;
          mram_write = results.c_mram_write;
          mram_full = results.c_mram_full;
          mram_way = results.c_mram_way;
          mram_tag = results.c_mram_tag;
          events.write_hit_sram = results.c_write_hit && !hit_mram;
          events.write_hit_mram = results.c_write_hit && hit_mram;
          event_push[1] = results.c_event_push;
          event_data[1] = results.c_event_data;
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
          if (way_valid[pass_way]) begin
            event_push[1] = 1'b1;
            event_data[1].sig_index = sig[pass_way];
            event_data[1].eviction = 1'b1;
            event_data[1].reused = state[pass_way].reused;
          end
          if (way_valid[pass_way] && state[pass_way].dirty) begin
            evict_alloc.valid  = 1'b1;
            evict_alloc.source = DATA_NONE;
            evict_alloc.line   = line_of({tag[pass_way], pass.line[2+:SET_W]}, bank_id);
            evict_alloc.poison = state[pass_way].poison;
          end
        end

        // REFETCH
        // A clean line whose data was uncorrectable is dropped, unless a write has replaced it.
        SOURCE_REFETCH: begin
          if (l2_hit && !hit_state.dirty) begin
            new_state[hit_way] = '0;
            new_state[hit_way].retired = hit_state.retired;
            event_push[1] = 1'b1;
            event_data[1].sig_index = sig[hit_way];
            event_data[1].eviction = 1'b1;
            event_data[1].reused = hit_state.reused;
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
            mshr_cmd.entry.line = line_of({tag[scrub_way], pass.line[2+:SET_W]}, bank_id);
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
          ok = results.m_ok;
          new_state = results.m_state;
          new_age = results.m_age;
          tag_write = results.m_tag_write | tag_write;
          for (int w = 0; w < NUM_WAYS; w++) begin
            if (results.m_tag_write[w]) begin
              new_tag[w] = results.m_tag[w];
              new_sig[w] = results.m_sig[w];
            end
          end
          evict_alloc = results.m_evict_alloc;
          sram_valid = results.m_sram_valid;
          sram_write = results.m_sram_write;
          sram_way = results.m_sram_way;
          mram_read = results.m_mram_read;
          mram_write = results.m_mram_write;
          mram_full = 1'b1;
          mram_way = results.m_mram_way;
          mram_tag = results.m_mram_tag;
          event_push[1] = results.m_event_push;
          event_data[1] = results.m_event_data;
        end

        // Set/way and by-address steps of a set with a migration in flight change nothing and
        // run again, so a flush or a pair drain waits for the migration.
        SOURCE_STEP, SOURCE_TAG: begin
          ok = results.s_ok && !(pass.source == SOURCE_STEP && migrate_set != '0);
          new_state = results.s_state;
          tag_write = results.s_tag_write | tag_write;
          for (int w = 0; w < NUM_WAYS; w++) begin
            if (results.s_tag_write[w]) begin
              new_tag[w] = results.s_tag[w];
              new_sig[w] = results.s_sig[w];
            end
          end
          evict_alloc = results.s_evict_alloc;
          sram_valid = results.s_sram_valid;
          sram_way = results.s_sram_way;
          mram_read = results.s_mram_read;
          mram_way = results.s_mram_way;
          mram_tag = results.s_mram_tag;
          event_push[1] = results.s_event_push;
          event_data[1] = results.s_event_data;
          if (results.s_sf_drop) new_sf_valid[sf_hit_way] = 1'b0;
          backinv_alloc = results.s_backinv_alloc;
          backinv_alloc_line = pass.line;
          backinv_alloc_pending = results.s_bi_mask;
          backinv_alloc_clean = results.s_backinv_clean;
          bi_mask = results.s_backinv_alloc ? results.s_bi_mask : '0;
        end

        SOURCE_REPLAY, SOURCE_CORE: begin
          ok = results.r_ok;
          blocker = results.r_blocker;
          new_state = results.r_state;
          new_age = results.r_age;
          new_sf_valid = results.r_sf_valid;
          new_sf_exclusive = results.r_sf_exclusive;
          new_sf_presence = results.r_sf_presence;
          new_sf_tag = results.r_sf_tag;
          mshr_cmd = results.r_mshr_cmd;
          evict_alloc = results.r_evict_alloc;
          backinv_alloc = results.r_backinv_alloc;
          backinv_alloc_line = results.r_backinv_line;
          backinv_alloc_pending = results.r_backinv_pending;
          reply = results.r_reply;
          snoop_mask = results.r_snoop_mask;
          snoop_op = results.r_snoop_op;
          bi_mask = results.r_bi_mask;
          sram_valid = results.r_sram_valid;
          sram_write = results.r_sram_write;
          sram_way = results.r_sram_way;
          mram_read = results.r_mram_read;
          mram_write = results.r_mram_write;
          mram_way = results.r_mram_way;
          mram_tag = results.r_mram_tag;
          event_push = results.r_event_push;
          event_data = results.r_event_data;
          bypass_tick = results.r_bypass_tick;
          events = results.r_events;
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
    migrate_req.cold_line = line_of({tag[victim_way], pass.line[2+:SET_W]}, bank_id);
    migrate_req.cold_sig = sig[victim_way];
    migrate_req.cold_state = row_state[victim_way];
    write_count = hit_state.write_count;
    if (partner_choice && ((pass.source == SOURCE_MSHR && results.c_write_hit) || results.r_mram_write)) begin
      if (write_count != 2'd3) write_count = write_count + 2'd1;
      new_state[hit_way].write_count = write_count;
      migrate_req.valid = write_count >= cfg.migrate_threshold && !over_threshold
          && victim_found && victim_way < WAY_W'(SRAM_WAYS)
          && new_state[hit_way].state != MESI_M
          && !(victim_valid && row_state[victim_way].state == MESI_M)
          && migrate_set == '0 && backinv_match == '0 && !write_match
          && (mshr_match & ~own_mshr) == '0;
    end
    if ((pass.source == SOURCE_CORE || pass.source == SOURCE_REPLAY) && results.r_demote) begin
      migrate_req.valid  = 1'b1;
      migrate_req.demote = 1'b1;
    end
    migrate_result = 2'(results.m_result);
    cold_write = results.m_cold_write;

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
        && (!ok || results.r_drop);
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
    events.ecc_corrected = 2'(pass.valid && |tag_corrected);
    events.ecc_uncorrectable = 2'(pass.valid && |tag_uncorrectable);
  end

endmodule
