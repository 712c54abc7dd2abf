// P3 decision of a core request: hazards, the coherence flow of its opcode, MSHR, victim and filter entry.
module bt_bank_request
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
    input pass_t pass,
    input mshr_t match_entry,
    input way_state_t hit_state,
    /* verilator lint_on UNUSEDSIGNAL */

    // lookup
    input logic       [  NUM_CORES-1:0]                  core_bit,
    input logic       [   SF_TAG_W-1:0]                  line_sf_tag,
    input logic       [SIG_INDEX_W-1:0]                  request_sig,
    input logic                                          l2_hit,
    input logic       [      WAY_W-1:0]                  hit_way,
    input logic                                          hit_mram,
    input logic       [   NUM_WAYS-1:0][      TAG_W-1:0] tag,
    input logic       [   NUM_WAYS-1:0][SIG_INDEX_W-1:0] sig,
    input way_state_t [   NUM_WAYS-1:0]                  state,
    input logic       [   NUM_WAYS-1:0][      WAY_W-1:0] age,

    // snoop filter
    input logic [  SF_WAYS-1:0]                sf_valid,
    input logic [  SF_WAYS-1:0]                sf_exclusive,
    input logic [  SF_WAYS-1:0][NUM_CORES-1:0] sf_presence,
    input logic [  SF_WAYS-1:0][ SF_TAG_W-1:0] sf_tag,
    input logic                                sf_hit,
    input logic [ SF_WAY_W-1:0]                sf_hit_way,
    input logic                                sf_free_found,
    input logic [ SF_WAY_W-1:0]                sf_free_way,
    input logic                                sf_victim_found,
    input logic [ SF_WAY_W-1:0]                sf_victim_way,
    input logic [NUM_CORES-1:0]                presence,
    input logic                                exclusive,
    input logic [NUM_CORES-1:0]                others,
    input logic                                listed,

    // placement and victim
    input logic             bypass,
    input logic             move_to_sram,
    input logic             sram_region,
    input logic             victim_found,
    input logic             held_by_backinv,
    input logic [WAY_W-1:0] victim_way,
    input logic             victim_valid,
    input logic             victim_dirty,
    input logic             learned_dead,

    // hazards
    input logic [          MSHRS-1:0] mshr_match,
    input logic [         MSHR_W-1:0] match_index,
    input logic                       write_match,
    input logic [    WRITE_SEQ_W-1:0] write_match_seq,
    input logic [BACKINV_ENTRIES-1:0] backinv_match,
    input logic [      BACKINV_W-1:0] backinv_index,
    input logic                       replay_blocked,
    // Only the set bits of the step's line are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input step_first_t                step_first,       // ways of refused set/way steps
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [       REPLAY_W-1:0] replay_block,
    input logic                       migrate_line,     // the line is in a migration buffer
    input logic                       migrate_buffer,
    input logic                       migrate_data,     // and its data is in the pass
    input logic [    SIG_INDEX_W-1:0] migrate_sig,      // signature of a demoted line
    input logic                       demote_ok,        // a reused SRAM victim may be demoted

    // resources
    input logic                     mshr_free_found,
    input logic [       MSHR_W-1:0] mshr_index,
    input logic                     bi_free_found,
    input logic                     evict_spare,
    input logic [      EVICT_W-1:0] evict_next_index,
    input logic [  WRITE_SEQ_W-1:0] next_write_seq,
    input logic [EGRESS_SLOT_W-1:0] egress_next_slot_core,

    // outcome
    output logic                                           ok,
    output blocker_t                                       blocker,
    output way_state_t    [   NUM_WAYS-1:0]                new_state,
    output logic          [   NUM_WAYS-1:0][    WAY_W-1:0] new_age,
    output logic          [    SF_WAYS-1:0]                new_sf_valid,
    output logic          [    SF_WAYS-1:0]                new_sf_exclusive,
    output logic          [    SF_WAYS-1:0][NUM_CORES-1:0] new_sf_presence,
    output logic          [    SF_WAYS-1:0][ SF_TAG_W-1:0] new_sf_tag,
    output mshr_cmd_t                                      mshr_cmd,
    output evict_alloc_t                                   evict_alloc,
    output logic                                           backinv_alloc,
    output logic          [LINE_ADDR_W-1:0]                backinv_alloc_line,
    output logic          [  NUM_CORES-1:0]                backinv_alloc_pending,
    output egress_alloc_t [  NUM_CORES-1:0]                reply,
    output logic          [  NUM_CORES-1:0]                snoop_mask,
    output snp_op_e                                        snoop_op,
    output logic          [  NUM_CORES-1:0]                bi_mask,

    // data arrays
    output logic                  sram_valid,
    output logic                  sram_write,
    output logic [           1:0] sram_way,
    output logic                  mram_read,
    output logic                  mram_write,
    output logic [MRAM_WAY_W-1:0] mram_way,
    output logic [MRAM_TAG_W-1:0] mram_tag,

    // training and counters
    output logic         [1:0] event_push,
    output place_event_t [1:0] event_data,
    output logic               bypass_tick,
    output bank_events_t       events,
    output logic               drop,         // a prefetch that would bring nothing in
    output logic               demote        // the victim goes to a migration buffer
);

  // A new core request that hits the way of a set/way step refused eight times waits behind
  // the step, so continuous traffic cannot keep the step out. Replayed requests were in the
  // bank before, and go first.
  logic behind_step;
  logic behind_power_step;
  logic behind_maint_step;

  assign behind_power_step = step_first.power.valid && hit_way == step_first.power.way
      && pass.line[2+:SET_W] == step_first.power.line[2+:SET_W];
  assign behind_maint_step = step_first.maint.valid && hit_way == step_first.maint.way
      && pass.line[2+:SET_W] == step_first.maint.line[2+:SET_W];
  assign behind_step = pass.source == SOURCE_CORE && !pass.prefetch && l2_hit
      && (behind_power_step || behind_maint_step);

  always_comb begin
    mshr_t alloc;
    logic need_filter_entry;
    logic need_mshr;
    logic read_hit;
    logic do_victim;
    grant_e grant;
    logic taken;
    logic filter_touched;
    logic [SF_WAY_W-1:0] filter_way;
    logic moved;
    logic from_buffer;

    ok = 1'b1;
    blocker = '0;
    new_state = state;
    new_age = age;
    new_sf_valid = sf_valid;
    new_sf_exclusive = sf_exclusive;
    new_sf_presence = sf_presence;
    new_sf_tag = sf_tag;
    mshr_cmd = '0;
    evict_alloc = '0;
    evict_alloc.line = pass.line;
    evict_alloc.poison = pass.poison;
    backinv_alloc = 1'b0;
    backinv_alloc_line = '0;
    backinv_alloc_pending = '0;
    reply = '0;
    snoop_mask = '0;
    snoop_op = SNP_INVALID;
    bi_mask = '0;
    sram_valid = 1'b0;
    sram_write = 1'b0;
    sram_way = hit_way[1:0];
    mram_read = 1'b0;
    mram_write = 1'b0;
    mram_way = MRAM_WAY_W'(hit_way - WAY_W'(SRAM_WAYS));
    mram_tag = tag_egress(pass.core, egress_next_slot_core);
    event_push = '0;
    event_data = '0;
    bypass_tick = 1'b0;
    events = '0;
    drop = 1'b0;
    filter_touched = 1'b0;
    filter_way = sf_hit_way;
    moved = 1'b0;
    demote = 1'b0;
    // A ReadShared that needs no snoop is answered from the migration buffer like a hit.
    from_buffer = migrate_line && migrate_data && pass.opcode == REQ_READ_SHARED
        && !pass.prefetch && !(exclusive && others != '0);

    alloc = '0;
    alloc.valid = 1'b1;
    alloc.opcode = pass.opcode;
    alloc.line = pass.line;
    alloc.core = pass.core;
    alloc.target = core_bit;
    alloc.target_prefetch = pass.prefetch ? core_bit : '0;
    alloc.target_id[pass.core] = pass.id;
    alloc.sig = request_sig;
    alloc.offset = pass.offset;
    alloc.amo_op = pass.amo_op;
    alloc.amo_size64 = pass.amo_size64;
    alloc.operand = pass.operand;
    alloc.hold_sf = sf_hit;
    alloc.sf_way = sf_hit_way;
    alloc.hold_way = l2_hit;
    alloc.way = hit_way;

    need_filter_entry = 1'b0;
    need_mshr = 1'b0;
    read_hit = 1'b0;
    do_victim = 1'b0;
    grant = GRANT_I;
    taken = 1'b0;

    // Malformed requests and refused atomics are answered with an error and change nothing.
    if (pass.opcode[3] || (pass.opcode == REQ_ATOMIC && amo_illegal(
            pass.amo_op, pass.amo_size64, pass.offset[2:0]
        ))) begin
      reply[pass.core].valid = 1'b1;
      reply[pass.core].msg   = response(RSP_ACK, pass.id, GRANT_I, 1'b1);
    end else if (behind_step) begin
      ok = 1'b0;
      blocker = '{kind: BLOCK_STEP, id: WRITE_SEQ_W'(!behind_power_step)};
    end else if (replay_blocked) begin
      ok = 1'b0;
      blocker = '{kind: BLOCK_REPLAY, id: WRITE_SEQ_W'(replay_block)};
    end else if (mshr_match != '0) begin
      if (pass.opcode == REQ_READ_SHARED && match_entry.opcode == REQ_READ_SHARED
          && !match_entry.target[pass.core]
          && (match_entry.phase == MSHR_READ || match_entry.phase == MSHR_FETCH
              || (match_entry.phase == MSHR_READY && match_entry.has_data))
          && (pass.prefetch || match_entry.hold_sf)) begin
        mshr_cmd.cmd = MSHR_CMD_MERGE;
        mshr_cmd.index = match_index;
        mshr_cmd.core = pass.core;
        mshr_cmd.id = pass.id;
        mshr_cmd.prefetch = pass.prefetch;
      end else if (!pass.prefetch) begin
        ok = 1'b0;
        blocker = '{kind: BLOCK_MSHR, id: WRITE_SEQ_W'(match_index)};
      end
    end else if (backinv_match != '0) begin
      ok = 1'b0;
      blocker = '{kind: BLOCK_BACKINV, id: WRITE_SEQ_W'(backinv_index)};
    end else if (write_match) begin
      ok = 1'b0;
      blocker = '{kind: BLOCK_WRITE, id: write_match_seq};
    end else if (migrate_line && pass.prefetch) begin
      // A prefetch of a line in migration completes with no effect.
    end else if (migrate_line && !from_buffer) begin
      ok = 1'b0;
      blocker = '{kind: BLOCK_MIGRATE, id: WRITE_SEQ_W'(migrate_buffer)};
    end else begin
      case (pass.opcode)
        REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE: begin
          if (pass.opcode == REQ_READ_SHARED && pass.prefetch) begin
            if (!l2_hit && !sf_hit) begin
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
            // A demoted line answered from its buffer trains its own signature as an SRAM hit.
            event_push[0] = 1'b1;
            event_data[0].sig_index = l2_hit ? sig[hit_way] : from_buffer ? migrate_sig
                : request_sig;
            event_data[0].is_write = 1'b0;
            event_data[0].reuse = (from_buffer && !l2_hit) ? REUSE_SHORT
                : (!l2_hit || hit_state.prefetch) ? REUSE_LONG
                : hit_mram ? REUSE_MEDIUM : REUSE_SHORT;
            // A hit that waits for snoops is the line's hit as well.
            if (l2_hit) begin
              new_state[hit_way].reused = 1'b1;
              new_state[hit_way].prefetch = 1'b0;
            end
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
            end else if (from_buffer) begin
              need_filter_entry = !sf_hit;
              grant = others != '0 ? GRANT_S : GRANT_E;
              reply[pass.core].valid = 1'b1;
              reply[pass.core].msg = response(RSP_DATA, pass.id, grant, 1'b0);
              reply[pass.core].msg.data = pass.data;
              filter_touched = 1'b1;
              // A swap's lines keep their ways until the commit, and a demoted line left SRAM.
              events.read_hit_sram = !(l2_hit && hit_mram);
              events.read_hit_mram = l2_hit && hit_mram;
              if (l2_hit) begin
                new_state[hit_way].state = grant == GRANT_E ? MESI_M : MESI_S;
                new_state[hit_way].reused = 1'b1;
                new_state[hit_way].prefetch = 1'b0;
                new_age = touch(age, hit_way);
              end
            end else if (l2_hit) begin
              need_filter_entry = !sf_hit;
              grant = (pass.opcode == REQ_READ_SHARED && others != '0) ? GRANT_S : GRANT_E;
              reply[pass.core].valid = 1'b1;
              reply[pass.core].msg = response(RSP_DATA, pass.id, grant, 1'b0);
              reply[pass.core].msg.poison = hit_state.poison;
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
              events.read_hit_sram = !hit_mram;
              events.read_hit_mram = hit_mram;
            end else begin
              need_mshr = 1'b1;
              need_filter_entry = !sf_hit;
              alloc.phase = MSHR_READ;
              alloc.hold_sf = 1'b1;
              do_victim = 1'b1;
            end
          end
        end

        REQ_ATOMIC: begin
          // Every holder is invalidated, the requester too, before the ALU runs.
          need_mshr = 1'b1;
          event_push[0] = 1'b1;
          event_data[0].sig_index = l2_hit ? sig[hit_way] : request_sig;
          event_data[0].is_write = 1'b1;
          event_data[0].reuse = (!l2_hit || hit_state.prefetch) ? REUSE_LONG
              : hit_mram ? REUSE_MEDIUM : REUSE_SHORT;
          if (presence != '0) begin
            alloc.phase = MSHR_SNOOP;
            alloc.snoop_pending = presence;
            snoop_mask = presence;
            snoop_op = SNP_INVALID;
            do_victim = !l2_hit;
          end else if (l2_hit) begin
            alloc.phase = MSHR_READY;
          end else begin
            alloc.phase = MSHR_READ;
            do_victim   = 1'b1;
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
            moved = move_to_sram && sram_region;
            // A moved line counts as an SRAM write hit, because its data is written there.
            events.write_hit_sram = l2_hit && (!hit_mram || moved);
            events.write_hit_mram = l2_hit && hit_mram && !moved;
            if (l2_hit && !moved) begin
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
            end else if (!l2_hit && bypass) begin
              // A bypassed WriteBack is a bypass decision, counted as a fill's is.
              do_victim = 1'b1;
              if (!evict_spare) begin
                ok = 1'b0;
                blocker.kind = BLOCK_ANY_EVICT;
              end
              evict_alloc.valid  = 1'b1;
              evict_alloc.source = DATA_NONE;
            end else begin
              // The MRAM copy of a moved line is dropped, and the fill writes SRAM.
              if (moved) begin
                new_state[hit_way] = '0;
                new_state[hit_way].retired = hit_state.retired;
              end
              need_mshr = 1'b1;
              do_victim = 1'b1;
              alloc.phase = MSHR_READY;
              alloc.target = '0;
              alloc.hold_sf = 1'b0;
              alloc.has_data = 1'b1;
              alloc.poison = pass.poison;
              if (moved) begin
                alloc.sig = sig[hit_way];
                alloc.reused = 1'b1;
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
            evict_alloc.poison = hit_state.poison;
            mram_tag = tag_evict(evict_next_index);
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
            if (l2_hit) begin
              new_state[hit_way] = '0;
              event_push[1] = 1'b1;
              event_data[1].sig_index = sig[hit_way];
              event_data[1].eviction = 1'b1;
              event_data[1].reused = hit_state.reused;
            end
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
              evict_alloc.poison = hit_state.poison;
              mram_tag = tag_evict(evict_next_index);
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
      if (do_victim && !bypass) begin
        if (!victim_found) begin
          ok = 1'b0;
          blocker.kind = held_by_backinv ? BLOCK_ANY_BACKINV : BLOCK_ANY_HOLD;
        end
        alloc.allocate = 1'b1;
        alloc.hold_way = 1'b1;
        alloc.way = victim_way;
        // A live SRAM victim is handed to a migration buffer instead, with its data read here.
        demote = victim_valid && victim_way < WAY_W'(SRAM_WAYS) && state[victim_way].reused
            && state[victim_way].state != MESI_M && demote_ok;
        if (demote) begin
          new_state[victim_way] = '0;
          new_state[victim_way].retired = state[victim_way].retired;
          sram_valid = 1'b1;
          sram_way = victim_way[1:0];
        end else if (victim_valid) begin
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
            evict_alloc.line = line_of({tag[victim_way], pass.line[2+:SET_W]}, bank_id);
            evict_alloc.poison = state[victim_way].poison;
            evict_alloc.source = victim_way >= WAY_W'(SRAM_WAYS) ? DATA_MRAM : DATA_SRAM;
            mram_tag = tag_evict(evict_next_index);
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
      if (do_victim && bypass) begin
        events.bypass = 1'b1;
        drop = pass.prefetch;
      end
      bypass_tick = do_victim && learned_dead;

      // SNOOP-FILTER ENTRY
      // A full set evicts an entry that no transaction holds and back-invalidates its holders.
      if (need_filter_entry) begin
        filter_way = sf_free_found ? sf_free_way : sf_victim_way;
        if (!sf_free_found && !sf_victim_found) begin
          ok = 1'b0;
          blocker.kind = BLOCK_ANY_HOLD;
        end
        if (!sf_free_found && sf_valid[sf_victim_way] && sf_presence[sf_victim_way] != '0) begin
          if (!bi_free_found) begin
            ok = 1'b0;
            blocker.kind = BLOCK_ANY_BACKINV;
          end
          backinv_alloc = 1'b1;
          backinv_alloc_line =
              line_of({sf_tag[sf_victim_way], pass.line[2+:SF_SET_W]}, bank_id);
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

endmodule
