// Handshake, queue and coherence assertions bound into every bank.
`ifndef SYNTHESIS
module bt_bank_checker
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
    input logic bank_ready,

    // core port
    input logic                      req_valid,
    // Records are bound whole, and the assertions read only some of their fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input bank_req_t                 req,
    input logic      [NUM_CORES-1:0] req_credit,
    input logic                      srsp_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [NUM_CORES-1:0] msg_valid,
    input core_msg_t [NUM_CORES-1:0] msg,
    input logic      [NUM_CORES-1:0] msg_ready,

    // memory
    input logic                   rd_valid,
    input logic                   rd_ready,
    input logic [LINE_ADDR_W-1:0] rd_line,
    input logic [ RD_ENTRY_W-1:0] rd_entry,
    input logic                   wr_valid,
    input logic                   wr_ready,
    input logic [LINE_ADDR_W-1:0] wr_line,
    input logic                   fill_valid,
    input logic [ RD_ENTRY_W-1:0] fill_entry,
    input logic                   refetch_read,

    // MRAM controller
    input logic       mram_rd_valid,
    input logic [4:0] mram_rd_space,
    input logic       mram_wr_valid,
    input logic [4:0] mram_wr_space,
    input logic       retire_valid,
    input logic       retire_ready,

    // tables
    input mshr_t         [          MSHRS-1:0]                  mshr,
    /* verilator lint_off UNUSEDSIGNAL */
    input mshr_cmd_t                                            mshr_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [  EVICT_ENTRIES-1:0]                  evict_valid,
    input logic          [  EVICT_ENTRIES-1:0][LINE_ADDR_W-1:0] evict_line,
    input logic          [    AWR_ENTRIES-1:0]                  await_valid,
    input logic          [    AWR_ENTRIES-1:0][LINE_ADDR_W-1:0] await_line,
    input logic          [          EVICT_W:0]                  evict_free_count,
    /* verilator lint_off UNUSEDSIGNAL */
    input evict_alloc_t                                         evict_alloc,
    /* verilator lint_on UNUSEDSIGNAL */
    input backinv_t      [BACKINV_ENTRIES-1:0]                  backinv,
    input logic                                                 backinv_alloc,
    input logic          [      BACKINV_W-1:0]                  backinv_alloc_index,
    input logic          [         REPLAY_W:0]                  replay_free_count,
    input logic                                                 replay_insert,
    input egress_alloc_t [      NUM_CORES-1:0]                  egress_first,
    input egress_alloc_t [      NUM_CORES-1:0]                  egress_second,
    input logic          [      NUM_CORES-1:0][EGRESS_SLOT_W:0] egress_free,

    // P0 and P4 passes and the row writes
    /* verilator lint_off UNUSEDSIGNAL */
    input pass_t                                     p0_pass,
    input logic       [NUM_CORES-1:0]                p0_egress,
    input pass_t                                     p4_pass,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                      p4_commit,
    input logic       [ NUM_WAYS-1:0]                tag_write,
    input logic       [ NUM_WAYS-1:0][    TAG_W-1:0] new_tag,
    input way_state_t [ NUM_WAYS-1:0]                new_state,
    input logic       [  SF_WAYS-1:0]                new_sf_valid,
    input logic       [  SF_WAYS-1:0]                new_sf_exclusive,
    input logic       [  SF_WAYS-1:0][NUM_CORES-1:0] new_sf_presence,
    input logic       [  SF_WAYS-1:0][ SF_TAG_W-1:0] new_sf_tag,

    // uncorrectable filter entry of the pass in P3
    input logic p3_valid,
    input logic sf_uncorrectable,

    // migration buffers
    input logic [MIGRATE_BUFFERS-1:0]                  hot_valid,
    input logic [MIGRATE_BUFFERS-1:0]                  cold_valid,
    input logic [MIGRATE_BUFFERS-1:0][LINE_ADDR_W-3:0] cold_key,
    input logic [       NUM_WAYS-1:0]                  way_busy,     // P3, named by a swap

    // outputs on the gated clock
    input logic clk_free,
    input logic clock_en,       // enable of the bank's clock gate
    input logic op_done,
    input logic report_valid,
    input logic report_lost,
    input logic tag_rsp_valid,
    input logic event_valid,
    input logic events_active   // an event is counted in this cycle
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // CREDITS AND INPUT QUEUES
  logic [NUM_CORES-1:0][3:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        held[c] <= held[c] + 4'(req_valid && req.core == CORE_W'(c)) - 4'(req_credit[c]);
      end
    end
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    a_credit_not_early :
    assert property (req_credit[c] |-> held[c] != '0 || (req_valid && req.core == CORE_W'(c)));
    a_queue_bound :
    assert property (held[c] <= 4'(INPUT_QUEUE_DEPTH));

    a_msg_stable :
    assert property (msg_valid[c] && !msg_ready[c] |=> msg_valid[c] && $stable(msg[c]));
    a_egress_room :
    assert property (
        2'(egress_first[c].valid) + 2'(egress_second[c].valid) <= 2'(egress_free[c])
        || egress_free[c] > 3'd2);
    a_second_after_first :
    assert property (egress_second[c].valid |-> egress_first[c].valid);

    // An atomic response carries the old value zero-extended.
    a_atomic_zero_extended :
    assert property (msg_valid[c] && !msg[c].is_snoop && msg[c].rsp_op == RSP_ATOMIC
                     |-> msg[c].data[LINE_W-1:WORD_W] == '0);
  end

  // NO TRANSFER BEFORE READY
  a_msg_ready_bank :
  assert property (msg_valid != '0 |-> bank_ready);
  a_srsp_ready_bank :
  assert property (srsp_ready |-> bank_ready);
  a_credit_ready_bank :
  assert property (req_credit != '0 |-> bank_ready);

  // MEMORY HANDSHAKES
  a_rd_stable :
  assert property (rd_valid && !rd_ready |=> rd_valid && $stable(rd_line) && $stable(rd_entry));
  a_wr_stable :
  assert property (wr_valid && !wr_ready |=> wr_valid && $stable(wr_line));
  a_rd_entry :
  assert property (rd_valid |-> rd_entry < RD_ENTRY_W'(MSHRS)
                   || (rd_entry == RD_ENTRY_W'(REFETCH_ENTRY) && refetch_read));

  // A read of a line is never issued while a write of that line is outstanding.
  logic read_after_write;

  always_comb begin
    read_after_write = 1'b0;
    for (int e = 0; e < EVICT_ENTRIES; e++) begin
      if (evict_valid[e] && evict_line[e] == rd_line) read_after_write = 1'b1;
    end
    for (int a = 0; a < AWR_ENTRIES; a++) begin
      if (await_valid[a] && await_line[a] == rd_line) read_after_write = 1'b1;
    end
  end

  a_no_read_over_write :
  assert property (rd_valid |-> !read_after_write);

  a_fill_owner :
  assert property (fill_valid && fill_entry < RD_ENTRY_W'(MSHRS)
                   |-> mshr[fill_entry[MSHR_W-1:0]].valid
                       && mshr[fill_entry[MSHR_W-1:0]].phase == MSHR_FETCH);

  // MRAM QUEUE SPACE
  // Both spaces already count the previous cycle's push.
  a_mram_read_space :
  assert property (mram_rd_valid |-> mram_rd_space != '0);
  a_mram_write_space :
  assert property (mram_wr_valid |-> mram_wr_space != '0);

  // RETIREMENT
  a_retire_handshake :
  assert property (retire_ready |-> retire_valid);
  a_retired_not_victim :
  assert property (mshr_cmd.cmd == MSHR_CMD_ALLOC && mshr_cmd.entry.allocate
                   |-> !new_state[mshr_cmd.entry.way].retired);

  // TABLE ALLOCATION
  a_mshr_alloc_free :
  assert property (mshr_cmd.cmd == MSHR_CMD_ALLOC |-> !mshr[mshr_cmd.index].valid);
  a_mshr_cmd_valid :
  assert property (mshr_cmd.cmd inside {MSHR_CMD_FREE, MSHR_CMD_MERGE, MSHR_CMD_SNOOP_DONE,
                                        MSHR_CMD_PHASE} |-> mshr[mshr_cmd.index].valid);
  a_evict_room :
  assert property (evict_alloc.valid |-> evict_free_count != '0);
  a_backinv_alloc_free :
  assert property (backinv_alloc |-> !backinv[backinv_alloc_index].valid);
  a_replay_room :
  assert property (replay_insert |-> replay_free_count != '0);

  // PREFETCHES
  // A prefetch reserves no egress entry, sends no message and never waits for replay.
  a_prefetch_no_egress :
  assert property (p0_pass.valid && p0_pass.prefetch |-> p0_egress == '0);
  a_prefetch_silent :
  assert property (p4_pass.valid && p4_pass.prefetch
                   |-> !egress_first[p4_pass.core].valid && !egress_second[p4_pass.core].valid);
  a_prefetch_no_replay :
  assert property (replay_insert |-> !p4_pass.prefetch);

  // SINGLE-PORT ARRAYS
  // A P0 read never meets a P4 write in the same tag, state, age or filter RAM.
  a_tag_port_free :
  assert property (p0_pass.valid |-> tag_write == '0);
  a_row_port_free :
  assert property (p0_pass.valid && p4_pass.valid |-> p0_pass.line[3:2] != p4_pass.line[3:2]);

  // Every snoop response belongs to a snoop still waiting for it.
  a_srsp_expected :
  assert property (
      p4_pass.valid && p4_pass.source == SOURCE_SNOOP_RSP
      |-> (p4_pass.index < 4'(BACKINV_SLOT_BASE))
          ? (mshr[p4_pass.index[MSHR_W-1:0]].valid
             && mshr[p4_pass.index[MSHR_W-1:0]].snoop_pending[p4_pass.core])
          : (backinv[p4_pass.index[BACKINV_W-1:0]].valid
             && backinv[p4_pass.index[BACKINV_W-1:0]].pending[p4_pass.core]));

  // LINE PLACEMENT
  // A tag written in P4 never names a line that another valid way of the set holds.
  logic duplicate_way;

  always_comb begin
    duplicate_way = 1'b0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      for (int v = 0; v < NUM_WAYS; v++) begin
        if (v != w && tag_write[w] && new_state[w].state != MESI_I
            && new_state[v].state != MESI_I && new_tag[v] == new_tag[w]) begin
          duplicate_way = 1'b1;
        end
      end
    end
  end

  a_one_way_per_line :
  assert property (p4_pass.valid |-> !duplicate_way);

  // Every row written in P4 holds each line in at most one valid way, and a demoted line that
  // sits in a migration buffer in none, except in the commit that places it.
  logic twice_in_row;
  logic demoted_in_row;

  always_comb begin
    twice_in_row = 1'b0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      for (int v = w + 1; v < NUM_WAYS; v++) begin
        if (new_state[w].state != MESI_I && new_state[v].state != MESI_I
            && new_tag[v] == new_tag[w]) begin
          twice_in_row = 1'b1;
        end
      end
    end
    demoted_in_row = 1'b0;
    for (int b = 0; b < MIGRATE_BUFFERS; b++) begin
      if (cold_valid[b] && !hot_valid[b] && cold_key[b][SET_W-1:0] == p4_pass.line[2+:SET_W]
          && !(p4_pass.source == SOURCE_MIGRATE && p4_pass.migrate.buffer == 1'(b)
               && p4_commit)) begin
        for (int w = 0; w < NUM_WAYS; w++) begin
          if (new_state[w].state != MESI_I && new_tag[w] == cold_key[b][SET_W+:TAG_W]) begin
            demoted_in_row = 1'b1;
          end
        end
      end
    end
  end

  a_line_in_one_way :
  assert property (p4_pass.valid |-> !twice_in_row)
  else $error("bank: a row written in P4 holds one line in two valid ways");

  a_demoted_line_in_no_way :
  assert property (p4_pass.valid |-> !demoted_in_row)
  else $error("bank: a row written in P4 holds a line that sits in a migration buffer");

  // WAYS IN A SWAP
  // Only the swap commit itself writes the tag of a way that a swap holds. A fill, a demotion,
  // a set/way step or a drain that took such a way would make the swap's commit cancel.
  logic [NUM_WAYS-1:0] p4_way_busy;
  logic [NUM_WAYS-1:0] own_ways;
  logic swap_commit;

  always_ff @(posedge clk) begin
    if (!rst_n) p4_way_busy <= '0;
    else p4_way_busy <= way_busy;
  end

  assign swap_commit = p4_pass.source == SOURCE_MIGRATE && p4_pass.migrate.kind == 2'd1;

  always_comb begin
    own_ways = '0;
    if (swap_commit) begin
      own_ways[p4_pass.migrate.mram_way] = 1'b1;
      own_ways[p4_pass.migrate.sram_way] = 1'b1;
    end
  end

  a_busy_way_kept :
  assert property (p4_pass.valid |-> (tag_write & p4_way_busy & ~own_ways) == '0)
  else $error("bank: a %s pass wrote the tag of a way held by a swap", p4_pass.source.name());

  // A miss reserves its fill way in the allocating pass, long before the fill writes the tag.
  a_busy_way_not_reserved :
  assert property (p4_pass.valid && p4_commit && mshr_cmd.cmd == MSHR_CMD_ALLOC
                   && mshr_cmd.entry.allocate |-> !p4_way_busy[mshr_cmd.entry.way])
  else $error("bank: a %s pass reserved way %0d, which a swap holds, for a fill",
              p4_pass.source.name(), mshr_cmd.entry.way);

  // COHERENCE STATE
  // After a committed request that needed no MSHR, an E line has no filter holders and an
  // M line has exactly one exclusive holder.
  logic  line_in_l2;
  mesi_e line_state;
  logic  filter_listed;
  logic  filter_exclusive_one;

  always_comb begin
    line_in_l2 = 1'b0;
    line_state = MESI_I;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (new_state[w].state != MESI_I && new_tag[w] == p4_pass.line[LINE_ADDR_W-1-:TAG_W]) begin
        line_in_l2 = 1'b1;
        line_state = new_state[w].state;
      end
    end
    filter_listed = 1'b0;
    filter_exclusive_one = 1'b0;
    for (int w = 0; w < SF_WAYS; w++) begin
      if (new_sf_valid[w] && new_sf_tag[w] == p4_pass.line[LINE_ADDR_W-1-:SF_TAG_W]
          && new_sf_presence[w] != '0) begin
        filter_listed = 1'b1;
        filter_exclusive_one = new_sf_exclusive[w] && $onehot(new_sf_presence[w]);
      end
    end
  end

  // Refused requests (reserved opcodes and illegal atomics) skip the hazard checks, so they
  // can meet a line whose back-invalidation is still in flight. A dropped prefetch can too.
  logic settled;
  assign settled = p4_pass.valid && p4_commit && p4_pass.source == SOURCE_CORE
      && mshr_cmd.cmd == MSHR_CMD_NONE && !p4_pass.opcode[3] && p4_pass.opcode != REQ_ATOMIC
      && !p4_pass.prefetch;

  // A dropped uncorrectable filter entry loses its line's holders, and the ways keep their
  // state, so the filter rules no longer hold for the lines of that filter set.
  localparam int SF_SETS = SETS / SF_SETS_DIVISOR;

  logic [SF_SETS-1:0] holders_lost;
  logic p4_sf_uncorrectable;
  logic filter_known;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      holders_lost <= '0;
      p4_sf_uncorrectable <= 1'b0;
    end else begin
      p4_sf_uncorrectable <= p3_valid && sf_uncorrectable;
      if (p4_pass.valid && p4_sf_uncorrectable) holders_lost[p4_pass.line[2+:SF_SET_W]] <= 1'b1;
    end
  end

  assign filter_known = !holders_lost[p4_pass.line[2+:SF_SET_W]] && !p4_sf_uncorrectable;

  a_exclusive_unlisted :
  assert property (settled && filter_known && line_in_l2 && line_state == MESI_E
                   |-> !filter_listed);
  a_modified_one_owner :
  assert property (settled && filter_known && line_in_l2 && line_state == MESI_M
                   |-> filter_exclusive_one);

  // A demotion commit writes its line's state from the snoop filter, because reads served
  // from the buffer may have granted it after the handover.
  logic  demote_commit;
  mesi_e filter_state;

  assign demote_commit = p4_pass.valid && p4_commit && p4_pass.source == SOURCE_MIGRATE
      && p4_pass.migrate.kind == 2'd2;
  assign filter_state = !filter_listed ? MESI_E : filter_exclusive_one ? MESI_M : MESI_S;

  a_demoted_state_from_filter :
  assert property (demote_commit && filter_known |-> line_in_l2 && line_state == filter_state)
  else $error("bank: a demotion commit wrote a state that disagrees with the snoop filter");

  // No core holds the line after an atomic has been performed.
  a_atomic_no_holder :
  assert property (p4_pass.valid && p4_commit && p4_pass.source == SOURCE_MSHR
                   && p4_pass.opcode == REQ_ATOMIC && mshr_cmd.cmd == MSHR_CMD_FREE
                   |-> !filter_listed);

  // PROOF PROPERTIES
  // The properties that make formal proves on bt_bank_egress, bt_mshr and bt_bank_decide,
  // checked here on the whole bank.

  // Egress order
  // Every message a core's stream sends is the oldest one allocated to it in P4.
  typedef struct packed {
    logic                   is_snoop;
    rsp_op_e                rsp_op;
    logic [REQ_ID_W-1:0]    id;
    grant_e                 grant;
    snp_op_e                snp_op;
    logic [SNP_SLOT_W-1:0]  snp_slot;
    logic [LINE_ADDR_W-1:0] line_addr;
  } stream_msg_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic stream_msg_t stream_msg(input core_msg_t message);
    stream_msg_t result;
    result = '0;
    result.is_snoop = message.is_snoop;
    if (message.is_snoop) begin
      result.snp_op = message.snp_op;
      result.snp_slot = message.snp_slot;
      result.line_addr = message.line_addr;
    end else begin
      result.rsp_op = message.rsp_op;
      result.id = message.id;
      result.grant = message.grant;
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  stream_msg_t [NUM_CORES-1:0][EGRESS_DEPTH-1:0] stream_q;
  logic [NUM_CORES-1:0][EGRESS_SLOT_W:0] stream_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_count_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        logic [EGRESS_SLOT_W:0] count;
        count = stream_count_q[c];
        if (msg_valid[c] && msg_ready[c] && count != '0) begin
          for (int k = 0; k < EGRESS_DEPTH - 1; k++) stream_q[c][k] <= stream_q[c][k+1];
          count = count - 1'b1;
        end
        if (egress_first[c].valid && int'(count) < EGRESS_DEPTH) begin
          stream_q[c][count[EGRESS_SLOT_W-1:0]] <= stream_msg(egress_first[c].msg);
          count = count + 1'b1;
        end
        if (egress_second[c].valid && int'(count) < EGRESS_DEPTH) begin
          stream_q[c][count[EGRESS_SLOT_W-1:0]] <= stream_msg(egress_second[c].msg);
          count = count + 1'b1;
        end
        stream_count_q[c] <= count;
      end
    end
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_stream
    a_stream_room :
    assert property (int'(stream_count_q[c]) + int'(egress_first[c].valid)
                     + int'(egress_second[c].valid) <= EGRESS_DEPTH + int'(msg_valid[c] && msg_ready[c]))
    else $error("bank: core %0d egress allocated past its depth", c);
    a_stream_order :
    assert property (msg_valid[c] |-> stream_count_q[c] != '0 && stream_msg(
        msg[c]
    ) == stream_q[c][0])
    else $error("bank: core %0d egress sent a message out of allocation order", c);
  end

  // MSHR and eviction entries
  logic [MSHRS-1:0] mshr_allocated_q;
  logic [5:0] evict_allocs_q;
  logic [5:0] evict_writes_q;
  logic [5:0] evict_live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mshr_allocated_q <= '0;
      evict_allocs_q   <= '0;
      evict_writes_q   <= '0;
    end else begin
      if (mshr_cmd.cmd == MSHR_CMD_ALLOC) mshr_allocated_q[mshr_cmd.index] <= 1'b1;
      if (mshr_cmd.cmd == MSHR_CMD_FREE) mshr_allocated_q[mshr_cmd.index] <= 1'b0;
      evict_allocs_q <= evict_allocs_q + 6'(evict_alloc.valid);
      evict_writes_q <= evict_writes_q + 6'(wr_valid && wr_ready);
    end
  end

  for (genvar m = 0; m < MSHRS; m++) begin : g_mshr_entry
    a_mshr_valid :
    assert property (mshr[m].valid == mshr_allocated_q[m])
    else $error("bank: MSHR %0d lost or kept past its free", m);
  end

  assign evict_live = evict_allocs_q - evict_writes_q;

  a_evict_count :
  assert property (6'(EVICT_ENTRIES) - 6'(evict_free_count) == evict_live && $countones(
      evict_valid
  ) == int'(evict_live))
  else $error("bank: eviction entries do not match allocations less writes");

  // Snoop filter
  // A written exclusive entry has one holder at most, and a grant of E names the only holder
  // of an exclusive entry.
  logic [NUM_CORES-1:0] granted_e;
  logic [NUM_CORES-1:0] listed_alone;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      granted_e[c] = (egress_first[c].valid && !egress_first[c].msg.is_snoop
                      && egress_first[c].msg.grant == GRANT_E)
          || (egress_second[c].valid && !egress_second[c].msg.is_snoop
              && egress_second[c].msg.grant == GRANT_E);
      listed_alone[c] = 1'b0;
      for (int w = 0; w < SF_WAYS; w++) begin
        if (new_sf_valid[w] && new_sf_tag[w] == p4_pass.line[LINE_ADDR_W-1-:SF_TAG_W]
            && new_sf_exclusive[w] && new_sf_presence[w] == NUM_CORES'(1) << c) begin
          listed_alone[c] = 1'b1;
        end
      end
    end
  end

  for (genvar w = 0; w < SF_WAYS; w++) begin : g_filter_way
    a_sf_exclusive_one :
    assert property (p4_pass.valid && new_sf_valid[w] && new_sf_exclusive[w] |-> $countones(
        new_sf_presence[w]
    ) <= 1)
    else $error("bank: filter way %0d gives two cores a line in E or M", w);
  end

  a_sf_grant_e :
  assert property (p4_pass.valid && p4_commit && filter_known |-> (granted_e & ~listed_alone) == '0)
  else $error("bank: E granted to a core that the filter does not list alone");

  // STOPPED CLOCK
  // An edge of the block clock that the bank does not see must find no pulse and no valid on
  // the bank's outputs, because the receiver would count or take it again at every such edge.
  a_stopped_op_done :
  assert property (@(posedge clk_free) disable iff (!rst_n) !clock_en |-> !op_done)
  else $error("bank: clock stopped with op_done high");

  a_stopped_reports :
  assert property (@(posedge clk_free) disable iff (!rst_n) !clock_en |->
                   !report_valid && !report_lost && !tag_rsp_valid && !events_active)
  else $error("bank: clock stopped with an error report, a tag-row response or an event");

  a_stopped_valids :
  assert property (@(posedge clk_free) disable iff (!rst_n) !clock_en |->
                   msg_valid == '0 && !rd_valid && !wr_valid && !event_valid && req_credit == '0)
  else $error("bank: clock stopped with a message, a memory request, a training event or a credit");

endmodule
`endif
