// P5 DATA STAGE
// Passes of neighbouring sets follow each other through P4 and P5, so a line that P5 takes
// from the wrong pass shows in a reply, in an SRAM write or in a memory write.
bit p5_watch = 0;
int unsigned p5_sram_writes = 0;
int unsigned p5_sram_reads = 0;
int unsigned p5_adjacent_reads = 0;  // SRAM reads in two consecutive cycles
int unsigned p5_mem_writes = 0;
bit p5_read_last = 0;

function automatic bit p5_held_dirty(input line_t line);
  for (int core = 0; core < NUM_CORES; core++) begin
    if (state_of(core, line) == ST_E || state_of(core, line) == ST_M) return 1;
    if (wb_buffer.exists(key(core, line))) return 1;
  end
  return 0;
endfunction

// Write-backs from the cores and MSHR completions other than atomics write the reference
// line. An L2 write to memory carries it too unless a core may hold a newer copy.
always @(posedge clk) begin
  if (!rst_n || !p5_watch) begin
    p5_read_last = 0;
  end else begin
    if (dut.u_pipe.q_sram_valid && dut.u_pipe.q_sram_write && dut.p4.pass.valid
          && !dut.p4.pass.poison && !poison_expected.exists(
            dut.p4.pass.line
        ) && ((dut.p4.pass.source inside {bt_bank_pkg::SOURCE_CORE, bt_bank_pkg::SOURCE_REPLAY} &&
               dut.p4.pass.opcode == REQ_WRITE_BACK) ||
              (dut.p4.pass.source == bt_bank_pkg::SOURCE_MSHR && dut.p4.pass.opcode != REQ_ATOMIC))
            ) begin
      p5_sram_writes++;
      if (dut.p4.pass.data !== golden_line(dut.p4.pass.line))
        fail($sformatf(
             "p5: SRAM write of %h by a %s pass, %s",
             dut.p4.pass.line,
             dut.p4.pass.opcode.name(),
             line_diff(
                 golden_line(dut.p4.pass.line), dut.p4.pass.data
             )
             ));
    end
    if (dut.u_pipe.q_sram_valid && !dut.u_pipe.q_sram_write) begin
      p5_sram_reads++;
      if (p5_read_last) p5_adjacent_reads++;
    end
    p5_read_last = dut.u_pipe.q_sram_valid && !dut.u_pipe.q_sram_write;
    if (mem_if.wr_valid && mem_if.wr_ready && !mem_if.wr_poison && !poison_expected.exists(
            mem_if.wr_line
        ) && !p5_held_dirty(
            mem_if.wr_line
        )) begin
      p5_mem_writes++;
      if (mem_if.wr_data !== golden_line(mem_if.wr_line))
        fail($sformatf(
             "p5: memory write of %h, %s",
             mem_if.wr_line,
             line_diff(
                 golden_line(mem_if.wr_line), mem_if.wr_data
             )
             ));
    end
  end
end

// One line per core in each of sets 1 to 5. With 16 sets the fifth shares the snoop-filter
// set of the first.
localparam int P5_SETS = 5;
line_t p5_line[NUM_CORES][P5_SETS];

task automatic p5_round(input op_kind_e kind);
  /*verilator no_inline_task*/
  for (int i = 0; i < P5_SETS; i++)
    for (int core = 0; core < NUM_CORES; core++) push_kind(core, kind, p5_line[core][i]);
  wait_all();
endtask

// HITS IN FOUR FILTER SETS AT ONCE
// Each core has one line in each of sets 1 to 4, which are the four snoop-filter sets of a
// 16-set bank, and starts its round in its own set. The heads of the four input queues are
// then in different filter sets, so a pass can follow the one ahead in every cycle that the
// set-conflict window allows, and the SRAM line of one pass is read while the pass ahead is in
// P5. Loads and stores read the line, and write-backs write it between the reads.
localparam int P5_STREAM_SETS = 4;
line_t p5_stream[NUM_CORES][P5_STREAM_SETS];

task automatic p5_stream_round(input op_kind_e kind);
  /*verilator no_inline_task*/
  for (int i = 0; i < P5_STREAM_SETS; i++)
    for (int core = 0; core < NUM_CORES; core++)
      push_kind(core, kind, p5_stream[core][(i+core)%P5_STREAM_SETS]);
  wait_all();
endtask

task automatic p5_stream_traffic(output line_t lines[$]);
  /*verilator no_inline_task*/
  lines.delete();
  for (int core = 0; core < NUM_CORES; core++)
    for (int i = 0; i < P5_STREAM_SETS; i++) begin
      p5_stream[core][i] = make_line(1 + i, 3400 + 16 * core + i);
      lines.push_back(p5_stream[core][i]);
    end
  p5_stream_round(OP_STORE);
  p5_stream_round(OP_EVICT);
  for (int round = 0; round < 24; round++) begin
    p5_stream_round(round % 3 == 2 ? OP_STORE : OP_LOAD);
    p5_stream_round(OP_EVICT);
  end
endtask

task automatic test_p5();
  /*verilator no_inline_task*/
  line_t every [$];
  line_t stream[$];
  msg_ready_percent = 100;
  send_percent = 100;
  answer_delay_max = 0;
  p5_watch = 1;
  for (int core = 0; core < NUM_CORES; core++)
    for (int i = 0; i < P5_SETS; i++) begin
      p5_line[core][i] = make_line(1 + i, 3000 + 16 * core + i);
      every.push_back(p5_line[core][i]);
    end

  // fills of SRAM, write-backs, hits and stores, each core on its own lines
  p5_round(OP_STORE);
  p5_round(OP_EVICT);
  p5_round(OP_LOAD);
  p5_round(OP_EVICT);
  p5_round(OP_STORE);
  p5_round(OP_EVICT);

  // every core reads every line, then each core stores to the lines of the next one
  for (int i = 0; i < P5_SETS; i++)
    for (int core = 0; core < NUM_CORES; core++)
      for (int owner = 0; owner < NUM_CORES; owner++) push_kind(core, OP_LOAD, p5_line[owner][i]);
  wait_all();
  for (int i = 0; i < P5_SETS; i++)
    for (int core = 0; core < NUM_CORES; core++)
      push_kind(core, OP_STORE, p5_line[(core+1)%NUM_CORES][i]);
  wait_all();
  evict_all();

  // back-to-back hits and write-backs in the four filter sets
  p5_stream_traffic(stream);
  evict_all();

  // random traffic on the same lines at full rate
  atomic_percent = 2;
  random_traffic(3000, every, 100);
  wait_all();
  evict_all();
  read_back(every);
  read_back(stream);
  $display(
      "p5: %0d SRAM reads, %0d of them in the cycle after another, %0d SRAM writes and %0d memory writes checked",
      p5_sram_reads, p5_adjacent_reads, p5_sram_writes, p5_mem_writes);
  expect_that(p5_adjacent_reads >= 100, $sformatf(
              "p5: only %0d SRAM reads followed another", p5_adjacent_reads));
  expect_that(
      p5_sram_writes >= 100 && p5_mem_writes >= 20, $sformatf(
      "p5: only %0d SRAM writes and %0d memory writes checked", p5_sram_writes, p5_mem_writes));
  p5_watch = 0;
endtask

// DEMOTION OF A LINE WITH AN UNCORRECTABLE ERROR
// Two bits of the first word flip in the SRAM row of the set in every SRAM way, so the victim
// of the demotion has a double-bit error. A clean victim is dropped and read again from
// memory. A dirty one is demoted with its poison bit, and its reads return poison.
function automatic int p5_data_ram(input int way);
  return bt_sram_inject_pkg::find($sformatf(".u_pipe.u_arrays.g_data[%0d].", way));
endfunction

task automatic p5_flip_set(input int unsigned set);
  /*verilator no_inline_task*/
  bt_sram_inject_pkg::row_mask_t mask;
  mask = '0;
  mask[0] = 1'b1;
  mask[1] = 1'b1;
  for (int way = 0; way < SRAM_WAYS; way++) begin
    int ram = p5_data_ram(way);
    bt_sram_inject_pkg::flip_stored(ram, set, mask);
    while (bt_sram_inject_pkg::pending(ram)) tick();
  end
  tick();
endtask

task automatic p5_demote_error(input int unsigned set, input bit dirty);
  /*verilator no_inline_task*/
  line_t live[$];
  line_t newcomer = make_line(set, 3200 + set);
  int unsigned requests_before = demote_requests;
  int unsigned writes_before;
  int unsigned mram_hits = 0;
  int unsigned misses = 0;
  int unsigned poisoned = 0;
  string what = dirty ? "dirty victim" : "clean victim";
  live.delete();
  if (dirty) begin
    fill_sram(1, set, 3100 + 8 * set, live);
  end else begin
    // core 1 has no MRAM way, so its reads fill SRAM, and a second read marks them reused
    cfg.mram_way_mask[1] = '0;
    for (int i = 0; i < SRAM_WAYS; i++) begin
      live.push_back(make_line(set, 3100 + 8 * set + i));
      do_op(1, OP_LOAD, live[i]);
      do_op(1, OP_EVICT, live[i]);
      do_op(3, OP_LOAD, live[i]);
      do_op(3, OP_EVICT, live[i]);
    end
    cfg.mram_way_mask[1] = '1;
  end
  writes_before = writes_to(live);
  p5_flip_set(set);
  if (dirty) foreach (live[i]) poison_expected[live[i]] = 1;

  mark_events();
  do_op(2, OP_STORE, newcomer);
  wait_migrate_idle();
  tick(2);
  $display("p5_demote_error: %s, %0d demotions taken, %0d migrations", what,
           demote_requests - requests_before, events_since(EV_MIGRATION));
  if (dirty) begin
    expect_that(demote_requests == requests_before + 1 && events_since(EV_MIGRATION) == 1,
                $sformatf("p5_demote_error: %s was not demoted", what));
  end else begin
    expect_that(demote_requests == requests_before && events_since(EV_MIGRATION) == 0, $sformatf(
                "p5_demote_error: %s was demoted", what));
    expect_that(writes_to(live) == writes_before, $sformatf(
                "p5_demote_error: %s was written to memory", what));
  end

  foreach (live[i]) begin
    mark_events();
    do_op(3, OP_LOAD, live[i]);
    mram_hits += events_since(EV_READ_HIT_MRAM);
    misses += events_since(EV_DEMAND_MISS);
    if (last_poison[3]) poisoned++;
    if (dirty && events_since(EV_READ_HIT_MRAM) == 1)
      expect_that(last_poison[3], $sformatf(
                  "p5_demote_error: demoted line %h came back from MRAM without poison", live[i]));
  end
  $display("p5_demote_error: %s, live lines read back with %0d MRAM hits, %0d misses, %0d poisoned",
           what, mram_hits, misses, poisoned);
  if (dirty) begin
    expect_that(
        mram_hits == 1 && poisoned == SRAM_WAYS, $sformatf(
        "p5_demote_error: %s, %0d MRAM hits and %0d poisoned reads", what, mram_hits, poisoned));
  end else begin
    expect_that(mram_hits == 0 && misses == 1 && poisoned == 0, $sformatf(
                "p5_demote_error: %s, %0d MRAM hits, %0d misses and %0d poisoned reads",
                what,
                mram_hits,
                misses,
                poisoned
                ));
  end
  evict_all();
  live.push_back(newcomer);
  read_back(live);
endtask

// POISON KEPT IN THE WAY STATE
// A fill whose memory read failed is poisoned, and its line is written with a good code. A
// later hit must still answer with poison, from SRAM and from MRAM.
task automatic p5_poisoned_hit(input int unsigned set, input bit sram);
  /*verilator no_inline_task*/
  line_t line = make_line(set, 3300 + set);
  string where = sram ? "SRAM" : "MRAM";
  if (sram) cfg.mram_way_mask[1] = '0;
  tb_bank_pkg::fill_error_line = line;
  tb_bank_pkg::fill_error_armed = 1;
  poison_expected[line] = 1;
  do_op(1, OP_LOAD, line);
  tb_bank_pkg::fill_error_armed = 0;
  cfg.mram_way_mask[1] = '1;
  expect_that(last_poison[1], $sformatf("p5_demote_error: fill of %h was not poisoned", line));
  do_op(1, OP_EVICT, line);
  mark_events();
  do_op(3, OP_LOAD, line);
  expect_that(events_since(sram ? EV_READ_HIT_SRAM : EV_READ_HIT_MRAM) == 1, $sformatf(
              "p5_demote_error: read of %h was not an %s hit", line, where));
  expect_that(
      last_poison[3], $sformatf(
      "p5_demote_error: %s hit of poisoned line %h with a good code returned no poison", where, line
      ));
  $display("p5_demote_error: poisoned %s line %h read back with poison %0d", where, line,
           last_poison[3]);

  // an atomic reads the poisoned copy into its MSHR and writes it back still poisoned
  do_op(2, OP_ATOMIC, line);
  expect_that(last_poison[2], $sformatf(
              "p5_demote_error: atomic on poisoned %s line %h returned no poison", where, line));
  do_op(0, OP_LOAD, line);
  expect_that(last_poison[0], $sformatf(
              "p5_demote_error: %s line %h lost its poison in an atomic", where, line));
  evict_all();
endtask

task automatic test_p5_demote_error();
  /*verilator no_inline_task*/
  send_percent = 100;
  p5_demote_error(5, 0);
  p5_demote_error(9, 1);
  p5_poisoned_hit(6, 1);
  p5_poisoned_hit(7, 0);
endtask

// TWO MIGRATIONS IN NEIGHBOURING SETS
// Swaps of sets 1 and 2 run in the two buffers at once. Every step pass must give exactly one
// result, in the order the passes entered P1 and a fixed few cycles later, and no two
// migration passes may be in P4 and P5 together.
bit p5_order_watch = 0;
int unsigned p5_step_issued[$];  // buffer of each step pass, in P1 order
int unsigned p5_step_done[$];  // buffer of each result, in arrival order
longint unsigned p5_step_cycle[$];
int unsigned p5_both_busy = 0;  // cycles with both buffers in use
int unsigned p5_p4_p5_meet = 0;  // cycles with step passes in P4 and in P5
int unsigned p5_request_meet = 0;  // cycles with a request in P5 and a step pass in P4

always @(posedge clk) begin
  if (rst_n && p5_order_watch) begin
    if (dut.p1.pass.valid && dut.p1.pass.source == bt_bank_pkg::SOURCE_MIGRATE) begin
      p5_step_issued.push_back(int'(dut.p1.pass.migrate.buffer));
      p5_step_cycle.push_back(cycle);
    end
    if (dut.u_pipe.u_migrate.mig_if.done_valid) begin
      int index;
      index = p5_step_done.size();
      p5_step_done.push_back(int'(dut.u_pipe.u_migrate.mig_if.done_buffer));
      if (index >= p5_step_issued.size())
        fail("p5_migrate_order: a step result reached the engine with no step pass");
      else if (p5_step_issued[index] != p5_step_done[index])
        fail($sformatf(
             "p5_migrate_order: result %0d is of buffer %0d at cycle %0d, its pass was of buffer %0d in P1 at cycle %0d",
             index,
             p5_step_done[index],
             cycle,
             p5_step_issued[index],
             p5_step_cycle[index]
             ));
      else if (cycle - p5_step_cycle[index] > 8)
        fail($sformatf(
             "p5_migrate_order: result %0d came %0d cycles after its pass entered P1",
             index,
             cycle - p5_step_cycle[index]
             ));
    end
    if (dut.u_pipe.u_migrate.u_engine.phase_q[0] != bt_migrate_pkg::PHASE_FREE
        && dut.u_pipe.u_migrate.u_engine.phase_q[1] != bt_migrate_pkg::PHASE_FREE)
      p5_both_busy++;
    if (dut.p4.pass.valid && dut.p4.pass.source == bt_bank_pkg::SOURCE_MIGRATE) begin
      if (dut.p5.pass.valid && dut.p5.pass.source == bt_bank_pkg::SOURCE_MIGRATE) p5_p4_p5_meet++;
      if (dut.u_pipe.u_migrate.mig_if.req_valid) p5_request_meet++;
    end
  end
end

task automatic test_p5_migrate_order();
  /*verilator no_inline_task*/
  line_t cold_a[$];
  line_t cold_b[$];
  line_t every[$];
  line_t hot_a = make_line(1, 3500);
  line_t hot_b = make_line(2, 3501);
  int unsigned swaps_before;
  send_percent = 100;
  msg_ready_percent = 100;

  // hot MRAM lines written twice, their sets full of reused SRAM lines
  fill_sram(1, 1, 3510, cold_a);
  fill_sram(3, 2, 3520, cold_b);
  write_round(0, hot_a);
  write_round(2, hot_b);
  write_round(0, hot_a);
  write_round(2, hot_b);
  wait_migrate_idle();

  // the third write of both lines at once, so both swaps are in flight together
  swaps_before = swap_requests;
  mark_events();
  p5_order_watch = 1;
  push_kind(0, OP_LOAD, hot_a);
  push_kind(2, OP_LOAD, hot_b);
  wait_all();
  push_kind(0, OP_STORE, hot_a);
  push_kind(2, OP_STORE, hot_b);
  wait_all();
  push_kind(0, OP_EVICT, hot_a);
  push_kind(2, OP_EVICT, hot_b);
  wait_all();
  wait_migrate_idle();
  p5_order_watch = 0;

  $display(
      "p5_migrate_order: %0d swaps, %0d migrations, %0d step passes, %0d results, %0d cycles with both buffers busy, %0d with step passes in P4 and P5, %0d with a request in P5 beside a step in P4",
      swap_requests - swaps_before, events_since(EV_MIGRATION), p5_step_issued.size(),
      p5_step_done.size(), p5_both_busy, p5_p4_p5_meet, p5_request_meet);
  expect_that(swap_requests == swaps_before + 2 && events_since(EV_MIGRATION) == 2, $sformatf(
              "p5_migrate_order: %0d swaps and %0d migrations, expected 2 of each",
              swap_requests - swaps_before,
              events_since(
                  EV_MIGRATION
              )
              ));
  expect_that(p5_both_busy > 0, "p5_migrate_order: the two swaps were never in flight together");
  expect_that(p5_step_issued.size() >= 4 && p5_step_done.size() == p5_step_issued.size(), $sformatf(
              "p5_migrate_order: %0d step passes and %0d results",
              p5_step_issued.size(),
              p5_step_done.size()
              ));
  expect_that(p5_p4_p5_meet == 0, $sformatf(
              "p5_migrate_order: step passes in P4 and P5 together in %0d cycles", p5_p4_p5_meet));

  every = cold_a;
  foreach (cold_b[i]) every.push_back(cold_b[i]);
  every.push_back(hot_a);
  every.push_back(hot_b);
  evict_all();
  read_back(every);
endtask

// DEMOTION ONTO A QUEUED WRITE
// Every core may use only MRAM way 7, which holds dirty D, and the macro is held busy so that
// D's write-back stays in the write queue. A demotion into the set then evicts D and writes the
// demoted line into way 7 in one P4: the eviction read is forwarded from D's entry while the
// demoted line merges into the same entry. The read must return D, and D must reach memory.
int unsigned p5_same_row = 0;  // P4 cycles of a migration pass with an MRAM read and write

always @(posedge clk) begin
  if (rst_n && dut.p4.pass.valid && dut.p4.pass.source == bt_bank_pkg::SOURCE_MIGRATE
      && dut.q_mram_write && dut.u_pipe.mram_read)
    p5_same_row++;
end

task automatic test_p5_demote_queued();
  /*verilator no_inline_task*/
  int unsigned set = 6;
  line_t live[$];
  line_t every[$];
  line_t dirty_line = make_line(set, 3610);
  line_t newcomer = make_line(set, 3620);
  int unsigned requests_before;
  int unsigned writes_before;
  longint unsigned start;
  send_percent = 100;
  msg_ready_percent = 100;
  foreach (cfg.mram_way_mask[core]) cfg.mram_way_mask[core] = 12'b0000_0000_1000;

  fill_sram(1, set, 3600, live);
  mram_line(dirty_line, set, 1);

  // D written again while the macro is busy, so its write waits in the queue
  do_op(0, OP_LOAD, dirty_line);
  do_op(0, OP_STORE, dirty_line);
  bt_mram_inject_pkg::force_busy(mram_macro(set), 100_000);
  do_op(0, OP_EVICT, dirty_line);
  tick(10);

  requests_before = demote_requests;
  writes_before   = writes_one(dirty_line);
  mark_events();
  do_op(2, OP_STORE, newcomer);
  start = cycle;
  while (p5_same_row == 0) begin
    if (cycle - start > 5000) fail("p5_demote_queued: no demotion commit evicted D");
    tick();
  end
  tick(20);
  bt_mram_inject_pkg::busy_cycles[mram_macro(set)] = 0;
  wait_migrate_idle();
  start = cycle;
  while (writes_one(
      dirty_line
  ) == writes_before) begin
    if (cycle - start > 5000)
      fail($sformatf("p5_demote_queued: %h was not written back", dirty_line));
    tick();
  end
  tick(20);
  $display(
      "p5_demote_queued: %0d demotions, %0d migrations, %0d commit cycles with an MRAM read and write",
      demote_requests - requests_before, events_since(EV_MIGRATION), p5_same_row);
  expect_that(demote_requests == requests_before + 1 && events_since(EV_MIGRATION) == 1,
              "p5_demote_queued: the demotion did not commit once");
  expect_that(memory_line(dirty_line) === golden_line(dirty_line), $sformatf(
              "p5_demote_queued: memory copy of %h is not its last write", dirty_line));

  foreach (cfg.mram_way_mask[core]) cfg.mram_way_mask[core] = '1;
  evict_all();
  every = live;
  every.push_back(dirty_line);
  every.push_back(newcomer);
  read_back(every);
endtask
