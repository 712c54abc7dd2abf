// Cover points of the P3 decision: request outcomes, filter transitions, atomics and scrub.
`ifndef SYNTHESIS
module bt_bank_decision_cover
  import bt_pkg::*;
  import bt_bank_pkg::*;
#(
    parameter int SETS = 1024,
    localparam int SET_W = $clog2(SETS),
    localparam int SF_SET_W = SET_W - 2,
    localparam int SF_TAG_W = LINE_ADDR_W - 2 - SF_SET_W
) (
    input logic clk,
    input logic rst_n,

    // Records are bound whole, and the points read only some of their fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input pass_t                         pass,
    input logic                          commit,
    input logic                          l2_hit,
    input logic                          hit_mram,
    input mshr_cmd_t                     mshr_cmd,
    input mshr_t                         match_entry,
    input mshr_t                         current,
    input logic                          hit_current_way,  // hit in the way the MSHR holds
    input logic                          hit_dirty,
    input egress_alloc_t [NUM_CORES-1:0] egress_first,
    /* verilator lint_on UNUSEDSIGNAL */

    // snoop-filter row as read and as written
    input logic [ SF_WAYS-1:0]                sf_valid,
    input logic [ SF_WAYS-1:0]                sf_exclusive,
    input logic [ SF_WAYS-1:0][NUM_CORES-1:0] sf_presence,
    input logic [ SF_WAYS-1:0][ SF_TAG_W-1:0] sf_tag,
    input logic [ SF_WAYS-1:0]                new_sf_valid,
    input logic [ SF_WAYS-1:0]                new_sf_exclusive,
    input logic [ SF_WAYS-1:0][NUM_CORES-1:0] new_sf_presence,
    input logic [ SF_WAYS-1:0][ SF_TAG_W-1:0] new_sf_tag,
    input logic [SF_WAY_W-1:0]                sf_victim_way,
    input logic                               backinv_alloc,
    input logic                               backinv_done
);

  // REQUEST OUTCOMES
  // Prefetches are ReadShared passes with the prefetch bit, and are counted apart.
  logic request;
  logic legal;
  logic merge;
  logic hit;
  logic miss;
  logic fill;
  logic hit_sram;
  logic hit_in_mram;
  logic miss_sram;
  logic miss_mram;
  logic merge_sram;
  logic merge_mram;

  assign legal = !pass.opcode[3] && !(pass.opcode == REQ_ATOMIC && amo_illegal(
      pass.amo_op, pass.amo_size64, pass.offset[2:0]
  ));
  assign request = pass.valid && commit && legal
      && (pass.source == SOURCE_CORE || pass.source == SOURCE_REPLAY);
  assign merge = request && mshr_cmd.cmd == MSHR_CMD_MERGE;
  assign hit = request && l2_hit && !merge;
  assign miss = request && !l2_hit && !merge;
  assign fill = mshr_cmd.cmd == MSHR_CMD_ALLOC && mshr_cmd.entry.allocate;
  assign hit_sram = hit && !hit_mram;
  assign hit_in_mram = hit && hit_mram;
  assign miss_sram = miss && fill && mshr_cmd.entry.way < WAY_W'(SRAM_WAYS);
  assign miss_mram = miss && fill && mshr_cmd.entry.way >= WAY_W'(SRAM_WAYS);
  assign merge_sram = merge && match_entry.allocate && match_entry.way < WAY_W'(SRAM_WAYS);
  assign merge_mram = merge && match_entry.allocate && match_entry.way >= WAY_W'(SRAM_WAYS);

  logic read_shared;
  logic prefetch;
  logic read_unique;
  logic clean_unique;
  logic write_back;
  logic evict;
  logic atomic;
  logic clean_shared;
  logic clean_invalid;

  assign read_shared = pass.opcode == REQ_READ_SHARED && !pass.prefetch;
  assign prefetch = pass.prefetch;
  assign read_unique = pass.opcode == REQ_READ_UNIQUE && !pass.prefetch;
  assign clean_unique = pass.opcode == REQ_CLEAN_UNIQUE && !pass.prefetch;
  assign write_back = pass.opcode == REQ_WRITE_BACK && !pass.prefetch;
  assign evict = pass.opcode == REQ_EVICT && !pass.prefetch;
  assign atomic = pass.opcode == REQ_ATOMIC && !pass.prefetch;
  assign clean_shared = pass.opcode == REQ_CLEAN_SHARED && !pass.prefetch;
  assign clean_invalid = pass.opcode == REQ_CLEAN_INVALID && !pass.prefetch;

  // READSHARED
  c_read_shared_hit_sram :
  cover property (@(posedge clk) disable iff (!rst_n) hit_sram && read_shared);
  c_read_shared_hit_mram :
  cover property (@(posedge clk) disable iff (!rst_n) hit_in_mram && read_shared);
  c_read_shared_miss_sram :
  cover property (@(posedge clk) disable iff (!rst_n) miss_sram && read_shared);
  c_read_shared_miss_mram :
  cover property (@(posedge clk) disable iff (!rst_n) miss_mram && read_shared);
  c_read_shared_merge_sram :
  cover property (@(posedge clk) disable iff (!rst_n) merge_sram && read_shared);
  c_read_shared_merge_mram :
  cover property (@(posedge clk) disable iff (!rst_n) merge_mram && read_shared);

  // PREFETCH
  c_prefetch_hit_sram :
  cover property (@(posedge clk) disable iff (!rst_n) hit_sram && prefetch);
  c_prefetch_hit_mram :
  cover property (@(posedge clk) disable iff (!rst_n) hit_in_mram && prefetch);
  c_prefetch_miss_sram :
  cover property (@(posedge clk) disable iff (!rst_n) miss_sram && prefetch);
  c_prefetch_miss_mram :
  cover property (@(posedge clk) disable iff (!rst_n) miss_mram && prefetch);
  c_prefetch_merge_sram :
  cover property (@(posedge clk) disable iff (!rst_n) merge_sram && prefetch);
  c_prefetch_merge_mram :
  cover property (@(posedge clk) disable iff (!rst_n) merge_mram && prefetch);

  // READUNIQUE
  c_read_unique_hit_sram :
  cover property (@(posedge clk) disable iff (!rst_n) hit_sram && read_unique);
  c_read_unique_hit_mram :
  cover property (@(posedge clk) disable iff (!rst_n) hit_in_mram && read_unique);
  c_read_unique_miss_sram :
  cover property (@(posedge clk) disable iff (!rst_n) miss_sram && read_unique);
  c_read_unique_miss_mram :
  cover property (@(posedge clk) disable iff (!rst_n) miss_mram && read_unique);

  // CLEANUNIQUE
  c_clean_unique_hit_sram :
  cover property (@(posedge clk) disable iff (!rst_n) hit_sram && clean_unique);
  c_clean_unique_hit_mram :
  cover property (@(posedge clk) disable iff (!rst_n) hit_in_mram && clean_unique);
  c_clean_unique_miss_sram :
  cover property (@(posedge clk) disable iff (!rst_n) miss_sram && clean_unique);
  c_clean_unique_miss_mram :
  cover property (@(posedge clk) disable iff (!rst_n) miss_mram && clean_unique);

  // WRITEBACK
  c_write_back_hit_sram :
  cover property (@(posedge clk) disable iff (!rst_n) hit_sram && write_back);
  c_write_back_hit_mram :
  cover property (@(posedge clk) disable iff (!rst_n) hit_in_mram && write_back);
  c_write_back_miss_sram :
  cover property (@(posedge clk) disable iff (!rst_n) miss_sram && write_back);
  c_write_back_miss_mram :
  cover property (@(posedge clk) disable iff (!rst_n) miss_mram && write_back);

  // EVICT
  c_evict_hit_sram :
  cover property (@(posedge clk) disable iff (!rst_n) hit_sram && evict);
  c_evict_hit_mram :
  cover property (@(posedge clk) disable iff (!rst_n) hit_in_mram && evict);
  c_evict_miss :
  cover property (@(posedge clk) disable iff (!rst_n) miss && evict);

  // ATOMIC
  c_atomic_hit_sram :
  cover property (@(posedge clk) disable iff (!rst_n) hit_sram && atomic);
  c_atomic_hit_mram :
  cover property (@(posedge clk) disable iff (!rst_n) hit_in_mram && atomic);
  c_atomic_miss_sram :
  cover property (@(posedge clk) disable iff (!rst_n) miss_sram && atomic);
  c_atomic_miss_mram :
  cover property (@(posedge clk) disable iff (!rst_n) miss_mram && atomic);

  // CLEANSHARED
  c_clean_shared_hit_sram :
  cover property (@(posedge clk) disable iff (!rst_n) hit_sram && clean_shared);
  c_clean_shared_hit_mram :
  cover property (@(posedge clk) disable iff (!rst_n) hit_in_mram && clean_shared);
  c_clean_shared_miss :
  cover property (@(posedge clk) disable iff (!rst_n) miss && clean_shared);

  // CLEANINVALID
  c_clean_invalid_hit_sram :
  cover property (@(posedge clk) disable iff (!rst_n) hit_sram && clean_invalid);
  c_clean_invalid_hit_mram :
  cover property (@(posedge clk) disable iff (!rst_n) hit_in_mram && clean_invalid);
  c_clean_invalid_miss :
  cover property (@(posedge clk) disable iff (!rst_n) miss && clean_invalid);

  // FILTER TRANSITIONS
  // An entry is none (invalid or no holder), one sharer, several sharers or owned. A way keeps
  // its line unless a new tag is written over a valid entry, which is a filter eviction.
  // Snoop responses change an entry one holder at a time, so owned to many, owned to owned and
  // many to owned pass through one or none and have no point of their own. Many to none is the
  // clean-invalidate by address of a shared line, which drops the entry as it snoops the holders.
  typedef enum logic [1:0] {
    FILTER_NONE  = 2'd0,
    FILTER_ONE   = 2'd1,
    FILTER_MANY  = 2'd2,
    FILTER_OWNED = 2'd3
  } filter_class_e;

  function automatic filter_class_e filter_class(input logic valid, input logic exclusive,
                                                 input logic [NUM_CORES-1:0] presence);
    if (!valid || presence == '0) return FILTER_NONE;
    if (exclusive) return FILTER_OWNED;
    if ($countones(presence) == 1) return FILTER_ONE;
    return FILTER_MANY;
  endfunction

  logic written;
  logic [SF_WAYS-1:0] same_line;
  logic [SF_WAYS-1:0] moved;  // holders changed
  filter_class_e [SF_WAYS-1:0] class_before;
  filter_class_e [SF_WAYS-1:0] class_after;

  assign written = pass.valid && commit;

  always_comb begin
    for (int w = 0; w < SF_WAYS; w++) begin
      class_before[w] = filter_class(sf_valid[w], sf_exclusive[w], sf_presence[w]);
      class_after[w] = filter_class(new_sf_valid[w], new_sf_exclusive[w], new_sf_presence[w]);
      same_line[w] = !sf_valid[w] || !new_sf_valid[w] || new_sf_tag[w] == sf_tag[w];
      moved[w] = new_sf_presence[w] != sf_presence[w];
    end
  end

  function automatic logic step(input filter_class_e [SF_WAYS-1:0] from_row,
                                input filter_class_e [SF_WAYS-1:0] to_row,
                                input logic [SF_WAYS-1:0] keep, input filter_class_e old_class,
                                input filter_class_e new_class, input logic [SF_WAYS-1:0] change);
    logic found;
    found = 1'b0;
    for (int w = 0; w < SF_WAYS; w++) begin
      if (keep[w] && change[w] && from_row[w] == old_class && to_row[w] == new_class) found = 1'b1;
    end
    return found;
  endfunction

  logic none_to_owned;
  logic none_to_many;
  logic one_to_many;
  logic one_to_owned;
  logic one_to_none;
  logic many_to_many;
  logic many_to_one;
  logic many_to_none;
  logic owned_to_one;
  logic owned_to_none;

  always_comb begin
    none_to_owned = step(class_before, class_after, same_line, FILTER_NONE, FILTER_OWNED, moved);
    none_to_many = step(class_before, class_after, same_line, FILTER_NONE, FILTER_MANY, moved);
    one_to_many = step(class_before, class_after, same_line, FILTER_ONE, FILTER_MANY, moved);
    one_to_owned = step(class_before, class_after, same_line, FILTER_ONE, FILTER_OWNED, '1);
    one_to_none = step(class_before, class_after, same_line, FILTER_ONE, FILTER_NONE, '1);
    many_to_many = step(class_before, class_after, same_line, FILTER_MANY, FILTER_MANY, moved);
    many_to_one = step(class_before, class_after, same_line, FILTER_MANY, FILTER_ONE, moved);
    many_to_none = step(class_before, class_after, same_line, FILTER_MANY, FILTER_NONE, '1);
    owned_to_one = step(class_before, class_after, same_line, FILTER_OWNED, FILTER_ONE, '1);
    owned_to_none = step(class_before, class_after, same_line, FILTER_OWNED, FILTER_NONE, '1);
  end

  c_filter_none_to_owned :
  cover property (@(posedge clk) disable iff (!rst_n) written && none_to_owned);
  c_filter_none_to_many :
  cover property (@(posedge clk) disable iff (!rst_n) written && none_to_many);
  c_filter_one_to_many :
  cover property (@(posedge clk) disable iff (!rst_n) written && one_to_many);
  c_filter_one_to_owned :
  cover property (@(posedge clk) disable iff (!rst_n) written && one_to_owned);
  c_filter_one_to_none :
  cover property (@(posedge clk) disable iff (!rst_n) written && one_to_none);
  c_filter_many_to_many :
  cover property (@(posedge clk) disable iff (!rst_n) written && many_to_many);
  c_filter_many_to_one :
  cover property (@(posedge clk) disable iff (!rst_n) written && many_to_one);
  c_filter_many_to_none :
  cover property (@(posedge clk) disable iff (!rst_n) written && many_to_none);
  c_filter_owned_to_one :
  cover property (@(posedge clk) disable iff (!rst_n) written && owned_to_one);
  c_filter_owned_to_none :
  cover property (@(posedge clk) disable iff (!rst_n) written && owned_to_none);

  // BACK-INVALIDATION
  // A request that evicts a listed filter entry snoops its holders, and the last response ends
  // it.
  logic filter_eviction;
  logic victim_owned;
  logic victim_many;

  assign filter_eviction = request && backinv_alloc;
  assign victim_owned = sf_exclusive[sf_victim_way];
  assign victim_many = $countones(sf_presence[sf_victim_way]) > 1;

  c_backinv_shared :
  cover property (@(posedge clk) disable iff (!rst_n) filter_eviction && !victim_owned);
  c_backinv_owned :
  cover property (@(posedge clk) disable iff (!rst_n) filter_eviction && victim_owned);
  c_backinv_many :
  cover property (@(posedge clk) disable iff (!rst_n) filter_eviction && victim_many);
  c_backinv_done :
  cover property (@(posedge clk) disable iff (!rst_n) written && backinv_done);

  // ATOMICS
  logic atomic_done;

  assign atomic_done = pass.valid && commit && pass.source == SOURCE_MSHR
      && current.opcode == REQ_ATOMIC && egress_first[pass.core].valid
      && !egress_first[pass.core].msg.is_snoop && egress_first[pass.core].msg.rsp_op == RSP_ATOMIC;

  function automatic logic amo(input amo_op_e op, input logic size64);
    return current.amo_op == op && current.amo_size64 == size64;
  endfunction

  c_atomic_swap_32 :
  cover property (@(posedge clk) disable iff (!rst_n) atomic_done && amo(AMO_SWAP, 1'b0));
  c_atomic_swap_64 :
  cover property (@(posedge clk) disable iff (!rst_n) atomic_done && amo(AMO_SWAP, 1'b1));
  c_atomic_add_32 :
  cover property (@(posedge clk) disable iff (!rst_n) atomic_done && amo(AMO_ADD, 1'b0));
  c_atomic_add_64 :
  cover property (@(posedge clk) disable iff (!rst_n) atomic_done && amo(AMO_ADD, 1'b1));
  c_atomic_and_32 :
  cover property (@(posedge clk) disable iff (!rst_n) atomic_done && amo(AMO_AND, 1'b0));
  c_atomic_and_64 :
  cover property (@(posedge clk) disable iff (!rst_n) atomic_done && amo(AMO_AND, 1'b1));
  c_atomic_or_32 :
  cover property (@(posedge clk) disable iff (!rst_n) atomic_done && amo(AMO_OR, 1'b0));
  c_atomic_or_64 :
  cover property (@(posedge clk) disable iff (!rst_n) atomic_done && amo(AMO_OR, 1'b1));
  c_atomic_xor_32 :
  cover property (@(posedge clk) disable iff (!rst_n) atomic_done && amo(AMO_XOR, 1'b0));
  c_atomic_xor_64 :
  cover property (@(posedge clk) disable iff (!rst_n) atomic_done && amo(AMO_XOR, 1'b1));
  c_atomic_smin_32 :
  cover property (@(posedge clk) disable iff (!rst_n) atomic_done && amo(AMO_SMIN, 1'b0));
  c_atomic_smin_64 :
  cover property (@(posedge clk) disable iff (!rst_n) atomic_done && amo(AMO_SMIN, 1'b1));
  c_atomic_smax_32 :
  cover property (@(posedge clk) disable iff (!rst_n) atomic_done && amo(AMO_SMAX, 1'b0));
  c_atomic_smax_64 :
  cover property (@(posedge clk) disable iff (!rst_n) atomic_done && amo(AMO_SMAX, 1'b1));
  c_atomic_umin_32 :
  cover property (@(posedge clk) disable iff (!rst_n) atomic_done && amo(AMO_UMIN, 1'b0));
  c_atomic_umin_64 :
  cover property (@(posedge clk) disable iff (!rst_n) atomic_done && amo(AMO_UMIN, 1'b1));
  c_atomic_umax_32 :
  cover property (@(posedge clk) disable iff (!rst_n) atomic_done && amo(AMO_UMAX, 1'b0));
  c_atomic_umax_64 :
  cover property (@(posedge clk) disable iff (!rst_n) atomic_done && amo(AMO_UMAX, 1'b1));
  c_atomic_cas_32 :
  cover property (@(posedge clk) disable iff (!rst_n) atomic_done && amo(AMO_CAS, 1'b0));
  c_atomic_cas_64 :
  cover property (@(posedge clk) disable iff (!rst_n) atomic_done && amo(AMO_CAS, 1'b1));

  // SCRUB OUTCOMES
  logic scrub_done;
  logic scrub_corrected;
  logic scrub_uncorrectable;

  assign scrub_done = pass.valid && commit && pass.source == SOURCE_MSHR && current.scrub
      && hit_current_way;
  assign scrub_corrected = scrub_done && !current.poison && current.corrected;
  assign scrub_uncorrectable = scrub_done && current.poison;

  c_scrub_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_corrected);
  c_scrub_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_uncorrectable && !hit_dirty);
  c_scrub_poisoned :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_uncorrectable && hit_dirty);

endmodule
`endif
