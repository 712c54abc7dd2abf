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
  for (int i = 0; i < P5_SETS; i++)
    for (int core = 0; core < NUM_CORES; core++) push_kind(core, kind, p5_line[core][i]);
  wait_all();
endtask

task automatic test_p5();
  line_t every[$];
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

  // random traffic on the same lines at full rate
  atomic_percent = 2;
  random_traffic(3000, every, 100);
  wait_all();
  evict_all();
  read_back(every);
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

task automatic test_p5_demote_error();
  send_percent = 100;
  p5_demote_error(5, 0);
  p5_demote_error(9, 1);
endtask
