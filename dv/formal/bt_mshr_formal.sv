// MSHR and eviction-entry bookkeeping of bt_mshr: every allocation is freed exactly once.
module bt_mshr_formal
  import bt_pkg::*;
  import bt_bank_pkg::*;
#(
    parameter bit EVICTIONS = 1'b0,  // prove the eviction entries, else the MSHRs
    parameter bit HAZARD = 1'b0  // both halves run, only the read hazard is proved
) (
    input logic clk,

    // free inputs
    input mshr_cmd_t                      cmd,
    input evict_alloc_t                   evict_alloc,
    input logic                           mram_valid,
    input logic         [    EVICT_W-1:0] mram_index,
    input logic                           mram_mshr_valid,
    input logic         [     MSHR_W-1:0] mram_mshr_index,
    input logic                           refetch_read,
    input logic         [LINE_ADDR_W-1:0] refetch_line,
    input logic                           rd_ready,
    input logic                           fill_valid,
    input logic         [ RD_ENTRY_W-1:0] fill_entry,
    input logic                           wr_ready,
    input logic                           wr_done,
    input logic                           watch             // picks the watched eviction
);

  localparam int COUNT_W = 6;
  localparam bit MSHR_PART = !EVICTIONS && !HAZARD;
  localparam bit EVICT_PART = EVICTIONS && !HAZARD;

  // RESET
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  // UNIT
  bt_mem_if mem_if ();

  mshr_t [MSHRS-1:0] entry;
  logic [EVICT_ENTRIES-1:0] evict_valid;
  logic [EVICT_ENTRIES-1:0][LINE_ADDR_W-1:0] evict_line;
  logic [AWR_ENTRIES-1:0] await_valid;
  logic [AWR_ENTRIES-1:0][LINE_ADDR_W-1:0] await_line;
  logic [EVICT_W:0] evict_free_count;
  logic [EVICT_W-1:0] evict_next_index;
  logic [MSHRS-1:0] mshr_freed;
  logic evict_freed;

  assign mem_if.rd_ready = rd_ready;
  assign mem_if.fill_valid = fill_valid;
  assign mem_if.fill_entry = fill_entry;
  assign mem_if.fill_data = '0;
  assign mem_if.fill_error = 1'b0;
  assign mem_if.wr_ready = wr_ready;
  assign mem_if.wr_done = wr_done;
  assign mem_if.wr_error = 1'b0;

  bt_mshr u_mshr (
      .clk             (clk),
      .rst_n           (rst_n),
      .cmd             (cmd),
      .cmd_data        ('0),
      .evict_alloc     (evict_alloc),
      .evict_data      ('0),
      .sram_data       ('0),
      .sram_poison     (1'b0),
      .sram_corrected  (1'b0),
      .mram_valid      (mram_valid),
      .mram_index      (mram_index),
      .mram_mshr_valid (mram_mshr_valid),
      .mram_mshr_index (mram_mshr_index),
      .mram_data       ('0),
      .mram_poison     (1'b0),
      .mram_corrected  (1'b0),
      .refetch_read    (refetch_read),
      .refetch_line    (refetch_line),
      .refetch_issued  (),
      .mem_if          (mem_if),
      .entry           (entry),
      .buffer          (),
      .evict_valid     (evict_valid),
      .evict_line      (evict_line),
      .evict_seq       (),
      .await_valid     (await_valid),
      .await_line      (await_line),
      .await_seq       (),
      .evict_free_count(evict_free_count),
      .evict_next_index(evict_next_index),
      .next_write_seq  (),
      .write_done_count(),
      .mshr_freed      (mshr_freed),
      .evict_freed     (evict_freed),
      .demand_read     ()
  );

  // SHADOW MSHR STATE
  logic [MSHRS-1:0] allocated_q;
  logic [MSHRS-1:0] fetching_q;  // memory read taken, fill not yet in
  logic command_to_live;
  logic read_take;

  assign command_to_live = cmd.cmd == MSHR_CMD_FREE || cmd.cmd == MSHR_CMD_MERGE
      || cmd.cmd == MSHR_CMD_SNOOP_DONE || cmd.cmd == MSHR_CMD_PHASE;
  assign read_take = mem_if.rd_valid && rd_ready && mem_if.rd_entry != RD_ENTRY_W'(REFETCH_ENTRY);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocated_q <= '0;
      fetching_q  <= '0;
    end else begin
      if (cmd.cmd == MSHR_CMD_ALLOC) allocated_q[cmd.index] <= 1'b1;
      if (cmd.cmd == MSHR_CMD_FREE) allocated_q[cmd.index] <= 1'b0;
      if (read_take) fetching_q[mem_if.rd_entry[MSHR_W-1:0]] <= 1'b1;
      if (fill_valid && fill_entry < RD_ENTRY_W'(MSHRS)) fetching_q[fill_entry[MSHR_W-1:0]] <= 1'b0;
    end
  end

  // MSHR CONTRACT
  // P4 allocates only a free entry and sends every other command to a live one. Only a merge
  // reaches an entry that waits for its memory read or fill, because the completion and snoop
  // passes that free or move an entry come in the other phases. A fill or an MRAM line comes
  // only for an entry that waits for it.
  // The entry and eviction proofs each hold the other half of the unit idle.
  a_part :
  assume property (@(posedge clk) HAZARD || (EVICTIONS ? (cmd.cmd == MSHR_CMD_NONE
                   && !refetch_read && !fill_valid && !mram_mshr_valid)
                   : (!evict_alloc.valid && !mram_valid && !wr_done)));

  a_alloc_free :
  assume property (@(posedge clk) !rst_n || cmd.cmd != MSHR_CMD_ALLOC
                   || (!allocated_q[cmd.index] && cmd.entry.valid));
  a_command_live :
  assume property (@(posedge clk) !rst_n || !command_to_live || allocated_q[cmd.index]);
  a_read_kept :
  assume property (@(posedge clk) !rst_n || !command_to_live || cmd.cmd == MSHR_CMD_MERGE
                   || (entry[cmd.index].phase != MSHR_READ && !fetching_q[cmd.index]));
  a_fill_expected :
  assume property (@(posedge clk) !rst_n || !fill_valid || fill_entry == RD_ENTRY_W'(REFETCH_ENTRY)
                   || (fill_entry < RD_ENTRY_W'(MSHRS) && fetching_q[fill_entry[MSHR_W-1:0]]));
  a_mram_mshr_expected :
  assume property (@(posedge clk) !rst_n || !mram_mshr_valid
                   || (allocated_q[mram_mshr_index] && !fetching_q[mram_mshr_index]
                       && entry[mram_mshr_index].phase == MSHR_FETCH));

  // MSHR PROPERTIES
  p_mshr_valid :
  assert property (@(posedge clk) !MSHR_PART || !rst_n || (entry[0].valid == allocated_q[0]
                   && entry[1].valid == allocated_q[1] && entry[2].valid == allocated_q[2]
                   && entry[3].valid == allocated_q[3] && entry[4].valid == allocated_q[4]
                   && entry[5].valid == allocated_q[5] && entry[6].valid == allocated_q[6]
                   && entry[7].valid == allocated_q[7]));
  p_mshr_freed :
  assert property (@(posedge clk) !MSHR_PART || !rst_n || (mshr_freed & ~allocated_q) == '0);
  p_read_once :
  assert property (@(posedge clk) !MSHR_PART || !rst_n || !read_take
                   || (allocated_q[mem_if.rd_entry[MSHR_W-1:0]]
                       && !fetching_q[mem_if.rd_entry[MSHR_W-1:0]]
                       && entry[mem_if.rd_entry[MSHR_W-1:0]].phase == MSHR_READ));

  // EVICTION COUNTS
  logic [COUNT_W-1:0] allocs_q;
  logic [COUNT_W-1:0] writes_q;
  logic [COUNT_W-1:0] dones_q;
  logic [EVICT_ENTRIES-1:0] mram_wait_q;
  logic [EVICT_ENTRIES-1:0] sram_wait_q;  // the SRAM line comes in the next cycle
  logic write_take;

  assign write_take = mem_if.wr_valid && wr_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocs_q <= '0;
      writes_q <= '0;
      dones_q <= '0;
      mram_wait_q <= '0;
      sram_wait_q <= '0;
    end else begin
      allocs_q <= allocs_q + COUNT_W'(evict_alloc.valid);
      writes_q <= writes_q + COUNT_W'(write_take);
      dones_q  <= dones_q + COUNT_W'(wr_done);
      if (mram_valid) mram_wait_q[mram_index] <= 1'b0;
      sram_wait_q <= '0;
      if (evict_alloc.valid) begin
        mram_wait_q[evict_next_index-1'b1] <= evict_alloc.source == DATA_MRAM;
        sram_wait_q[evict_next_index-1'b1] <= evict_alloc.source == DATA_SRAM;
      end
    end
  end

  // EVICTION CONTRACT
  // P0 reserves an eviction entry for every allocation, an MRAM line comes only for an entry
  // that waits for it, and the AXI master answers only writes it has taken.
  a_evict_source :
  assume property (@(posedge clk) !evict_alloc.valid
                   || evict_alloc.source inside {DATA_NONE, DATA_SRAM, DATA_MRAM});
  a_evict_room :
  assume property (@(posedge clk) !rst_n || !evict_alloc.valid || evict_free_count != '0);
  a_mram_expected :
  assume property (@(posedge clk) !rst_n || !mram_valid || mram_wait_q[mram_index]);
  a_done_expected :
  assume property (@(posedge clk) !rst_n || !wr_done || writes_q != dones_q);

  // WATCHED EVICTION
  logic watch_armed_q;
  logic [COUNT_W-1:0] watch_number_q;
  logic [LINE_ADDR_W-1:0] watch_line_q;
  logic [EVICT_W-1:0] watch_slot_q;
  logic watch_mram_q;
  logic watch_written_q;
  logic watch_done_q;
  logic watch_start;

  assign watch_start = watch && evict_alloc.valid && !watch_armed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_armed_q <= 1'b0;
      watch_written_q <= 1'b0;
      watch_done_q <= 1'b0;
      watch_mram_q <= 1'b0;
      watch_number_q <= '0;
      watch_line_q <= '0;
      watch_slot_q <= '0;
    end else begin
      if (watch_start) begin
        watch_armed_q  <= 1'b1;
        watch_number_q <= allocs_q;
        watch_line_q   <= evict_alloc.line;
        watch_slot_q   <= evict_next_index - 1'b1;
        watch_mram_q   <= evict_alloc.source == DATA_MRAM;
      end
      if (watch_armed_q && mram_valid && mram_index == watch_slot_q) watch_mram_q <= 1'b0;
      if (watch_armed_q && !watch_written_q && write_take && writes_q == watch_number_q) begin
        watch_written_q <= 1'b1;
      end
      if (watch_armed_q && !watch_done_q && wr_done && dones_q == watch_number_q) begin
        watch_done_q <= 1'b1;
      end
    end
  end

  // Only the watched allocation carries line 1 and every other one line 0, which is enough to
  // tell it from any other entry.
  a_lines :
  assume property (@(posedge clk) HAZARD || !evict_alloc.valid
                   || evict_alloc.line == LINE_ADDR_W'(watch_start));

  // EVICTION PROPERTIES
  // Allocations, writes and responses are counted, and the watched allocation must be the
  // write and the response of its own number, once each.
  p_evict_count :
  assert property (@(posedge clk) !EVICT_PART || !rst_n
                   || COUNT_W'(EVICT_ENTRIES) - COUNT_W'(evict_free_count) == allocs_q - writes_q);
  p_evict_valid :
  assert property (@(posedge clk) !EVICT_PART || !rst_n || $countones(
      evict_valid
  ) == int'(COUNT_W'(allocs_q - writes_q)));
  p_await_valid :
  assert property (@(posedge clk) !EVICT_PART || !rst_n || $countones(
      await_valid
  ) == int'(COUNT_W'(writes_q - dones_q)));
  p_evict_freed :
  assert property (@(posedge clk) !EVICT_PART || !rst_n || evict_freed == write_take);
  p_watch_write :
  assert property (@(posedge clk) !EVICT_PART || !rst_n || !watch_armed_q || watch_written_q
                   || !write_take || writes_q != watch_number_q
                   || (!watch_mram_q && mem_if.wr_line == watch_line_q));
  p_watch_unique :
  assert property (@(posedge clk) !EVICT_PART || !rst_n || !watch_armed_q || !write_take
                   || (!watch_written_q && writes_q == watch_number_q) || mem_if.wr_line == '0);
  p_watch_done :
  assert property (@(posedge clk) !EVICT_PART || !rst_n || !watch_armed_q || watch_done_q
                   || !wr_done || dones_q != watch_number_q || watch_written_q);
  p_watch_pending :
  assert property (@(posedge clk) !EVICT_PART || !rst_n || !watch_armed_q || watch_written_q
                   || (evict_valid[watch_slot_q] && evict_line[watch_slot_q] == watch_line_q));


  // EVICTION INVARIANTS
  // The design's pointers and counts follow the counters above, which makes the properties
  // provable by induction.
  localparam int AWR_W = $clog2(AWR_ENTRIES);

  p_evict_sram :
  assert property (@(posedge clk) !EVICT_PART || !rst_n || !u_mshr.evict_sram
                   || sram_wait_q[u_mshr.evict_sram_index]);
  p_evict_pointers :
  assert property (@(posedge clk) !EVICT_PART || !rst_n
                   || (u_mshr.evict_write_ptr == allocs_q[EVICT_W-1:0]
                       && u_mshr.evict_read_ptr == writes_q[EVICT_W-1:0]
                       && COUNT_W'(u_mshr.evict_count) == allocs_q - writes_q
                       && int'(u_mshr.evict_count) <= EVICT_ENTRIES));
  p_await_pointers :
  assert property (@(posedge clk) !EVICT_PART || !rst_n
                   || (u_mshr.await_write_ptr == writes_q[AWR_W-1:0]
                       && u_mshr.await_read_ptr == dones_q[AWR_W-1:0]
                       && COUNT_W'(u_mshr.await_count) == writes_q - dones_q
                       && int'(u_mshr.await_count) <= AWR_ENTRIES));

  for (genvar e = 0; e < EVICT_ENTRIES; e++) begin : g_evict_entry
    p_entry_valid :
    assert property (@(posedge clk) !EVICT_PART || !rst_n
                     || evict_valid[e] == (EVICT_W'(e) - u_mshr.evict_read_ptr
                                           < EVICT_W'(u_mshr.evict_count)
                                           || u_mshr.evict_count == (EVICT_W + 1)'(EVICT_ENTRIES)));
    p_entry_ready :
    assert property (@(posedge clk) !EVICT_PART || !rst_n || !evict_valid[e]
                     || u_mshr.evict_ready[e] == !(mram_wait_q[e] || sram_wait_q[e]));
    p_entry_idle :
    assert property (@(posedge clk) !EVICT_PART || !rst_n || evict_valid[e]
                     || (!mram_wait_q[e] && !sram_wait_q[e]));
    p_entry_sram :
    assert property (@(posedge clk) !EVICT_PART || !rst_n || !sram_wait_q[e]
                     || (u_mshr.evict_sram && u_mshr.evict_sram_index == EVICT_W'(e)
                         && !mram_wait_q[e]));
    p_entry_line :
    assert property (@(posedge clk) !EVICT_PART || !rst_n || !evict_valid[e]
                     || evict_line[e] == LINE_ADDR_W'(watch_armed_q && !watch_written_q
                                                     && watch_slot_q == EVICT_W'(e)));
  end

  for (genvar a = 0; a < AWR_ENTRIES; a++) begin : g_await_entry
    p_await_entry :
    assert property (@(posedge clk) !EVICT_PART || !rst_n
                     || await_valid[a] == (AWR_W'(a) - u_mshr.await_read_ptr
                                           < AWR_W'(u_mshr.await_count)
                                           || u_mshr.await_count == (AWR_W + 1)'(AWR_ENTRIES)));
  end

  p_watch_state :
  assert property (@(posedge clk) !EVICT_PART || !rst_n
                   || (!watch_armed_q && !watch_written_q && !watch_done_q) || (watch_armed_q
                   && watch_slot_q == watch_number_q[EVICT_W-1:0] && watch_line_q == 1
                       && (watch_written_q || (watch_number_q - writes_q < allocs_q - writes_q
                                               && watch_mram_q == mram_wait_q[watch_slot_q]))
                       && (!watch_written_q || watch_done_q
                           || watch_number_q - dones_q < writes_q - dones_q)
                       && (!watch_done_q || watch_written_q)));

  // READ HAZARD
  // The MSHR read candidate is the lowest entry waiting for its read. A read is chosen only
  // when no eviction entry and no write awaiting its response holds the candidate's line.
  logic [MSHR_W-1:0] candidate;
  logic [LINE_ADDR_W-1:0] candidate_line;
  logic hazard_expected;
  logic [MSHR_W-1:0] candidate_q;
  logic candidate_clear_q;
  logic read_valid_q;

  always_comb begin
    candidate = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (entry[m].valid && entry[m].phase == MSHR_READ) candidate = MSHR_W'(m);
    end
    candidate_line  = entry[candidate].line;
    hazard_expected = 1'b0;
    for (int e = 0; e < EVICT_ENTRIES; e++) begin
      if (evict_valid[e] && evict_line[e] == candidate_line) hazard_expected = 1'b1;
    end
    for (int a = 0; a < AWR_ENTRIES; a++) begin
      if (await_valid[a] && await_line[a] == candidate_line) hazard_expected = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    candidate_q <= candidate;
    candidate_clear_q <= !hazard_expected;
    read_valid_q <= rst_n && mem_if.rd_valid;
  end

  p_read_hazard :
  assert property (@(posedge clk) !HAZARD || !rst_n || u_mshr.read_hazard == hazard_expected);
  p_read_clear :
  assert property (@(posedge clk) !HAZARD || !rst_n || !mem_if.rd_valid || read_valid_q
                   || mem_if.rd_entry == RD_ENTRY_W'(REFETCH_ENTRY)
                   || (mem_if.rd_entry == RD_ENTRY_W'(candidate_q) && candidate_clear_q));
endmodule
