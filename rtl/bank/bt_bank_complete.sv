// P3 decision of a completion pass: a snoop response or an MSHR that is ready to finish.
module bt_bank_complete
  import bt_pkg::*;
  import bt_bank_pkg::*;
(
    // Records arrive whole, and each flow reads only its own fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input pass_t pass,
    input mshr_t current,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [WORD_W-1:0] amo_old,

    // lookup
    input logic       [NUM_CORES-1:0]                  core_bit,
    input logic                                        l2_hit,
    input logic       [    WAY_W-1:0]                  hit_way,
    input logic                                        hit_mram,
    input logic       [ NUM_WAYS-1:0][SIG_INDEX_W-1:0] sig,
    input way_state_t [ NUM_WAYS-1:0]                  state,
    input logic       [ NUM_WAYS-1:0][      WAY_W-1:0] age,
    input logic                                        sf_hit,
    input logic       [ SF_WAY_W-1:0]                  sf_hit_way,
    input logic       [  SF_WAYS-1:0]                  sf_valid,
    input logic       [  SF_WAYS-1:0]                  sf_exclusive,
    input logic       [  SF_WAYS-1:0][  NUM_CORES-1:0] sf_presence,
    input logic       [NUM_CORES-1:0]                  presence,
    input logic                                        exclusive,
    input logic                                        backinv_last,
    input logic                                        backinv_clean,
    input logic                                        scrub_held,     // a scrub MSHR holds the line
    input logic       [   MSHR_W-1:0]                  scrub_index,

    // resources
    input logic                                      evict_spare,
    input logic [    EVICT_W-1:0]                    evict_next_index,
    input logic [WRITE_SEQ_W-1:0]                    next_write_seq,
    input logic [  NUM_CORES-1:0][EGRESS_SLOT_W-1:0] egress_next_slot,

    // outcome
    output logic ok,
    output way_state_t [NUM_WAYS-1:0] new_state,
    output logic [NUM_WAYS-1:0][WAY_W-1:0] new_age,
    output logic fill,  // tag write of the reserved way
    output logic [SF_WAYS-1:0] new_sf_valid,
    output logic [SF_WAYS-1:0] new_sf_exclusive,
    output logic [SF_WAYS-1:0][NUM_CORES-1:0] new_sf_presence,
    output mshr_cmd_t mshr_cmd,
    output logic evict_valid,
    output data_source_e evict_source,
    output logic backinv_done,
    output egress_alloc_t [NUM_CORES-1:0] reply,

    // data arrays
    output logic                  sram_valid,
    output logic                  sram_write,
    output logic [           1:0] sram_way,
    output logic                  mram_read,
    output logic                  mram_write,
    output logic                  mram_full,
    output logic [MRAM_WAY_W-1:0] mram_way,
    output logic [MRAM_TAG_W-1:0] mram_tag,
    output logic                  write_hit,

    // eviction event of a line that leaves the L2
    output logic         event_push,
    output place_event_t event_data
);

  // DATA ACCESS OF ONE WAY
  logic access_read;
  logic access_write;
  logic [WAY_W-1:0] access_way;

  always_comb begin
    sram_valid = 1'b0;
    sram_write = 1'b0;
    mram_read  = 1'b0;
    mram_write = 1'b0;
    sram_way   = access_way[1:0];
    mram_way   = MRAM_WAY_W'(access_way - WAY_W'(SRAM_WAYS));
    if (access_way >= WAY_W'(SRAM_WAYS)) begin
      mram_read  = access_read;
      mram_write = access_write;
    end else begin
      sram_valid = access_read || access_write;
      sram_write = access_write;
    end
  end

  // FLOWS
  always_comb begin
    logic dirty_data;
    logic last;
    logic wants_data;
    logic [NUM_CORES-1:0] demand;
    logic single;
    logic allocate;
    grant_e grant;
    logic [NUM_CORES-1:0] holders_after;
    snp_op_e snoop_op;
    logic from_l2;

    ok = 1'b1;
    new_state = state;
    new_age = age;
    fill = 1'b0;
    new_sf_valid = sf_valid;
    new_sf_exclusive = sf_exclusive;
    new_sf_presence = sf_presence;
    mshr_cmd = '0;
    evict_valid = 1'b0;
    evict_source = DATA_NONE;
    backinv_done = 1'b0;
    reply = '0;
    access_read = 1'b0;
    access_write = 1'b0;
    access_way = hit_way;
    mram_full = 1'b0;
    mram_tag = tag_egress(pass.core, egress_next_slot[pass.core]);
    write_hit = 1'b0;
    event_push = 1'b0;
    event_data = '0;
    event_data.sig_index = sig[hit_way];
    event_data.eviction = 1'b1;
    event_data.reused = state[hit_way].reused;
    dirty_data = pass.snoop_rsp == SRSP_HIT_DIRTY;
    last = 1'b0;
    wants_data = 1'b0;
    demand = current.target & ~current.target_prefetch;
    single = demand != '0 && (demand & (demand - 1'b1)) == '0;
    allocate = current.allocate && !l2_hit;
    grant = GRANT_I;
    holders_after = '0;
    snoop_op = SNP_INVALID;
    from_l2 = l2_hit && !current.has_data;

    if (pass.source == SOURCE_SNOOP_RSP) begin
      // SNOOP RESPONSES
      // Snoop data updates the L2 copy, or goes to memory because it never allocates. It is
      // not a write hit, which only a taken WriteBack or an Atomic counts.
      if (dirty_data) begin
        if (l2_hit) begin
          new_state[hit_way].dirty = 1'b1;
          new_state[hit_way].poison = pass.poison;
          access_write = 1'b1;
        end else begin
          evict_valid = 1'b1;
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
            || current.opcode == REQ_ATOMIC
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
          new_state[hit_way].state = state_from_filter(sf_hit && new_sf_valid[sf_hit_way],
                                                       new_sf_exclusive[sf_hit_way], holders_after);
        end
      end else begin
        backinv_done = 1'b1;
        // A scrub that read the line before this answer must not write its copy over it.
        if (dirty_data && scrub_held) begin
          mshr_cmd.cmd   = MSHR_CMD_SUPERSEDE;
          mshr_cmd.index = scrub_index;
        end
        if (backinv_clean) begin
          // A CleanShared snoop of a clean by address leaves the holder in S.
          if (sf_hit) begin
            if (pass.snoop_rsp == SRSP_MISS) new_sf_presence[sf_hit_way][pass.core] = 1'b0;
            new_sf_exclusive[sf_hit_way] = 1'b0;
          end
          if (l2_hit) begin
            new_state[hit_way].state =
                state_from_filter(sf_hit, 1'b0, sf_hit ? new_sf_presence[sf_hit_way] : '0);
          end
        end else if (l2_hit && backinv_last) begin
          new_state[hit_way].state = MESI_E;
        end
      end

    end else if (current.phase == MSHR_ACK) begin
      // ACKNOWLEDGEMENT AFTER WRITE RESPONSES
      reply[pass.core].valid = 1'b1;
      reply[pass.core].msg = response(RSP_ACK, current.target_id[pass.core], GRANT_I, 1'b0);
      mshr_cmd.cmd = MSHR_CMD_FREE;
      mshr_cmd.index = pass.index[MSHR_W-1:0];

    end else if (current.scrub) begin
      // SCRUB
      // Corrected data is written back whole. An uncorrectable clean line is dropped, to be read
      // again from memory, and an uncorrectable dirty one is poisoned.
      mshr_cmd.cmd = MSHR_CMD_FREE;
      mshr_cmd.index = pass.index[MSHR_W-1:0];
      access_way = current.way;
      if (l2_hit && hit_way == current.way && !current.superseded) begin
        if (current.poison) begin
          if (state[hit_way].dirty) begin
            new_state[hit_way].poison = 1'b1;
          end else begin
            new_state[hit_way] = '0;
            new_state[hit_way].retired = state[hit_way].retired;
            event_push = 1'b1;
          end
        end else if (current.corrected) begin
          access_write = 1'b1;
          mram_full = 1'b1;
        end
      end

    end else if (current.opcode == REQ_ATOMIC && from_l2) begin
      // ATOMIC, FIRST READ THE L2 COPY INTO THE BUFFER
      // SRAM data lands in P4 with this pass, MRAM data some cycles later.
      access_read = 1'b1;
      mshr_cmd.cmd = MSHR_CMD_PHASE;
      mshr_cmd.index = pass.index[MSHR_W-1:0];
      mshr_cmd.phase = hit_mram ? MSHR_FETCH : MSHR_READY;
      mshr_cmd.load_sram = !hit_mram;
      mshr_cmd.poison = state[hit_way].poison;
      mram_tag = tag_mshr(pass.index[MSHR_W-1:0]);

    end else begin
      mshr_cmd.cmd   = MSHR_CMD_FREE;
      mshr_cmd.index = pass.index[MSHR_W-1:0];

      case (current.opcode)
        REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE: begin
          if (current.opcode == REQ_CLEAN_UNIQUE && !current.with_data) begin
            grant = GRANT_E;
            reply[pass.core].valid = 1'b1;
            reply[pass.core].msg = response(RSP_ACK, current.target_id[pass.core], GRANT_E, 1'b0);
          end else begin
            if (current.opcode == REQ_READ_SHARED) begin
              grant = (single && (presence & ~demand) == '0) ? GRANT_E : GRANT_S;
            end else begin
              grant = GRANT_E;
            end
            for (int c = 0; c < NUM_CORES; c++) begin
              // A prefetch target gets no message.
              if (demand[c]) begin
                reply[c].valid = 1'b1;
                reply[c].msg = response(RSP_DATA, current.target_id[c], grant, 1'b0);
                reply[c].msg.data = pass.data;
                reply[c].msg.poison = pass.poison || (from_l2 && state[hit_way].poison);
                if (from_l2) begin
                  reply[c].source = hit_source(hit_mram);
                  access_read = 1'b1;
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
            new_state[current.way].reused = current.reused;
          end
        end

        REQ_ATOMIC: begin
          // The ALU result is in the pass data, and no core holds the line any more.
          reply[pass.core].valid = 1'b1;
          reply[pass.core].msg = response(RSP_ATOMIC, current.target_id[pass.core], GRANT_I, 1'b0);
          reply[pass.core].msg.data = LINE_W'(amo_old);
          reply[pass.core].msg.poison = pass.poison;
          if (sf_hit) begin
            new_sf_valid[sf_hit_way] = 1'b0;
            new_sf_presence[sf_hit_way] = '0;
            new_sf_exclusive[sf_hit_way] = 1'b0;
          end
          if (allocate) begin
            new_state[current.way] = '0;
            new_state[current.way].state = MESI_E;
            new_state[current.way].dirty = 1'b1;
            new_state[current.way].poison = pass.poison;
          end else if (l2_hit) begin
            new_state[hit_way].state = MESI_E;
            new_state[hit_way].dirty = 1'b1;
            new_state[hit_way].poison = pass.poison;
            new_state[hit_way].reused = 1'b1;
            new_age = touch(age, hit_way);
            access_write = 1'b1;
            write_hit = 1'b1;
          end else begin
            // no way for the line: the result goes to memory
            if (!evict_spare) ok = 1'b0;
            evict_valid = 1'b1;
          end
        end

        REQ_CLEAN_SHARED, REQ_CLEAN_INVALID: begin
          if (l2_hit && state[hit_way].dirty) begin
            if (!evict_spare) ok = 1'b0;
            evict_valid = 1'b1;
            evict_source = hit_source(hit_mram);
            mram_tag = tag_evict(evict_next_index);
            access_read = 1'b1;
            new_state[hit_way].dirty = 1'b0;
          end
          if (current.opcode == REQ_CLEAN_INVALID) begin
            if (l2_hit) begin
              new_state[hit_way] = '0;
              event_push = 1'b1;
            end
            if (sf_hit) new_sf_valid[sf_hit_way] = 1'b0;
          end else if (l2_hit) begin
            new_state[hit_way].state = state_from_filter(sf_hit, exclusive, presence);
          end
          if ((l2_hit && state[hit_way].dirty) || current.write_wait) begin
            mshr_cmd.cmd = MSHR_CMD_PHASE;
            mshr_cmd.phase = MSHR_DRAIN;
            mshr_cmd.write_wait = l2_hit && state[hit_way].dirty;
            mshr_cmd.write_seq = next_write_seq;
          end else begin
            reply[pass.core].valid = 1'b1;
            reply[pass.core].msg   = response(RSP_ACK, current.target_id[pass.core], GRANT_I, 1'b0);
          end
        end

        REQ_EVICT: begin
          reply[pass.core].valid = 1'b1;
          reply[pass.core].msg   = response(RSP_ACK, current.target_id[pass.core], GRANT_I, 1'b1);
        end

        default: begin
          reply[pass.core].valid = 1'b1;
          reply[pass.core].msg   = response(RSP_ACK, current.target_id[pass.core], GRANT_I, 1'b1);
        end
      endcase

      // FILL OF THE RESERVED WAY
      if (allocate) begin
        fill = 1'b1;
        new_age = touch(age, current.way);
        access_way = current.way;
        access_write = 1'b1;
        mram_full = 1'b1;
      end
    end
  end

endmodule
