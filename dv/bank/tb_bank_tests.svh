// Directed and random tests of tb_bank, included inside the module.

  task automatic expect_that(input bit condition, input string message);
    /*verilator no_inline_task*/
    if (!condition) fail(message);
  endtask

  // SMOKE
  task automatic test_smoke();
    /*verilator no_inline_task*/
    line_t x = make_line(2, 11);
    line_t y = make_line(2, 12);
    send_percent = 100;

    do_op(0, OP_LOAD, x);
    expect_that(last_grant[0] == GRANT_E, $sformatf("lone ReadShared of %h got %s, not E", x,
                                                    last_grant[0].name()));
    do_op(1, OP_LOAD, x);
    expect_that(last_grant[1] == GRANT_S, $sformatf("second ReadShared of %h got %s, not S", x,
                                                    last_grant[1].name()));
    do_op(0, OP_STORE, x);
    do_op(1, OP_LOAD, x);
    do_op(2, OP_STORE, x);
    do_op(3, OP_LOAD, x);
    do_op(0, OP_STORE, y);
    do_op(0, OP_EVICT, y);
    do_op(1, OP_LOAD, y);
    do_op(1, OP_CLEAN_SHARED, y);
    do_op(2, OP_CLEAN_INVALID, x);

    begin
      op_t op = new_op(OP_ATOMIC, y);
      op.amo = AMO_ADD;
      op.size64 = 1;
      op.offset = 8;
      op.operand = 64'd5;
      push(3, op);
      wait_core(3);
      op = new_op(OP_ATOMIC, y);
      op.amo = AMO_CAS;
      op.size64 = 0;
      op.offset = 4;
      op.operand = {32'h0, golden_line(y)[63:32]};
      op.swap = 64'h1234_5678;
      push(0, op);
      wait_core(0);
    end
    do_op(2, OP_LOAD, y);
    evict_all();
    read_back('{x, y});
  endtask

  // O1: WRITE RESPONSE AGAINST A READ OF THE SAME LINE
  task automatic test_o1_write();
    /*verilator no_inline_task*/
    int unsigned set = 3;
    bit covered[int];
    send_percent = 100;
    tb_bank_pkg::done_latency_min = 2;
    tb_bank_pkg::done_latency_max = 8;
    for (int offset = -6; offset <= 6; offset++) begin
      line_t x = make_line(set, 100 + offset + 6);
      longint unsigned release_at;
      int fills = 0;
      int achieved;

      do_op(0, OP_STORE, x);
      tb_bank_pkg::hold_line = x;
      tb_bank_pkg::hold_release = 64'hFFFF_FFFF_FFFF_FFFF;
      tb_bank_pkg::hold_armed = 1;
      push_kind(0, OP_EVICT, x);
      while (!tb_bank_pkg::hold_active && !core_idle(0)) tick();
      while (!tb_bank_pkg::hold_active) begin
        line_t filler = make_line(set, 1000 + (offset + 6) * 64 + fills);
        do_op(1, OP_STORE, filler);
        do_op(1, OP_EVICT, filler);
        fills++;
        if (fills > 48) fail($sformatf("line %h was not written back after %0d fills of its set", x,
                                       fills));
      end

      release_at = cycle + 12;
      tb_bank_pkg::hold_release = release_at;
      while (longint'(cycle) + 1 < longint'(release_at) + longint'(offset)) tick();
      push_kind(2, OP_LOAD, x);
      wait_core(2);
      while (tb_bank_pkg::hold_active) tick();
      achieved = int'(last_sent[2]) - int'(tb_bank_pkg::done_cycle_of[x]);
      covered[achieved] = 1;
      $display("o1_write: line %h, ReadShared sampled %0d cycles after its wr_done, latency %0d",
               x, achieved, last_latency[2]);
      do_op(3, OP_STORE, x);
      do_op(2, OP_LOAD, x);
      do_op(1, OP_LOAD, x);
      evict_all();
    end
    for (int offset = -6; offset <= 6; offset++)
      expect_that(covered.exists(offset), $sformatf("o1_write: offset %0d was not reached",
                                                    offset));
  endtask

  // O1: SNOOP RESPONSE AGAINST A READ OF THE SAME LINE
  task automatic test_o1_snoop();
    /*verilator no_inline_task*/
    int unsigned set = 6;
    bit covered[int];
    send_percent = 100;
    for (int offset = -6; offset <= 6; offset++) begin
      line_t x = make_line(set, 200 + offset + 6);
      longint unsigned release_at;
      longint unsigned start;
      int achieved;
      bit pushed;

      do_op(0, OP_STORE, x);
      answer_hold[0] = 1;
      push_kind(1, OP_LOAD, x);
      start = cycle;
      while (answer_queue[0].size() == 0) begin
        if (cycle - start > 2000) fail($sformatf("no snoop reached core 0 for line %h", x));
        tick();
      end
      release_at = cycle + 12;
      pushed = 0;
      while (answer_hold[0] || !pushed) begin
        if (cycle + 1 >= release_at) answer_hold[0] = 0;
        if (longint'(cycle) + 1 == longint'(release_at) + longint'(offset)) begin
          push_kind(2, OP_LOAD, x);
          pushed = 1;
        end
        tick();
      end
      wait_all();
      achieved = int'(last_sent[2]) - int'(answer_taken_cycle[0]);
      covered[achieved] = 1;
      $display("o1_snoop: line %h, ReadShared sampled %0d cycles after the snoop response",
               x, achieved);
      do_op(3, OP_STORE, x);
      do_op(1, OP_LOAD, x);
      evict_all();
    end
    for (int offset = -6; offset <= 6; offset++)
      expect_that(covered.exists(offset), $sformatf("o1_snoop: offset %0d was not reached",
                                                    offset));
  endtask

  // O1: MRAM WRITE COMPLETION AGAINST A READ OF THE SAME LINE
  // The MRAM completion is inside the bank, so the read is swept over a window of 0 to 60 cycles
  // after the WriteBack that queued the write, with the fill's own write either still queued or
  // already done.
  task automatic test_o1_mram();
    /*verilator no_inline_task*/
    send_percent = 100;
    for (int gap = 0; gap <= 80; gap += 80) begin
      for (int delay = 0; delay <= 60; delay++) begin
        line_t x = make_line(delay, 300 + gap + delay);
        do_op(0, OP_LOAD, x);
        tick(gap);
        do_op(0, OP_STORE, x);
        do_op(0, OP_EVICT, x);
        tick(delay);
        do_op(1, OP_LOAD, x);
        do_op(1, OP_EVICT, x);
        if (delay % 4 == 0) begin
          do_op(2, OP_STORE, x);
          do_op(2, OP_EVICT, x);
          tick(delay);
          do_op(3, OP_LOAD, x);
          do_op(3, OP_EVICT, x);
        end
      end
    end
    evict_all();
  endtask

  // O2: ONE SET UNDER FILLS AND WRITEBACKS
  task automatic test_o2();
    /*verilator no_inline_task*/
    int unsigned set = 5;
    line_t owned[NUM_CORES][$];
    line_t every[$];
    send_percent = 100;
    tb_bank_pkg::fill_latency_min = 120;
    tb_bank_pkg::fill_latency_max = 220;

    for (int core = 0; core < 2; core++)
      for (int i = 0; i < 4; i++) begin
        line_t line = make_line(set, 400 + core * 16 + i);
        owned[core].push_back(line);
        every.push_back(line);
        do_op(core, OP_STORE, line);
      end

    // fills and allocating WriteBacks at once
    for (int i = 0; i < 4; i++) begin
      for (int core = 2; core < 4; core++) begin
        line_t line = make_line(set, 500 + core * 16 + i);
        every.push_back(line);
        push_kind(core, OP_STORE, line);
      end
      for (int core = 0; core < 2; core++) push_kind(core, OP_EVICT, owned[core][i]);
    end
    for (int i = 0; i < 8; i++) begin
      line_t line = make_line(set, 600 + i);
      every.push_back(line);
      push_kind(i % NUM_CORES, OP_LOAD, line);
    end
    wait_all();

    tb_bank_pkg::fill_latency_min = 80;
    tb_bank_pkg::fill_latency_max = 200;
    send_percent = 85;
    begin
      line_t footprint[$];
      footprint_of('{set}, 40, footprint);
      foreach (footprint[i]) every.push_back(footprint[i]);
      random_traffic(1500, footprint, 60);
    end
    wait_all();
    evict_all();
    read_back(every);
  endtask

  // O2: SWAPS FORCED IN ONE SET WHILE OTHER LINES OF IT ARE FILLED AND WRITTEN BACK
  task automatic test_o2_migrate();
    /*verilator no_inline_task*/
    int unsigned set = 5;
    line_t every[$];
    line_t hot;
    int unsigned migrations_before = event_count[5];
    send_percent = 100;
    // an MRAM line written past the migrate threshold while the set is busy
    tb_bank_pkg::fill_latency_min = 30;
    tb_bank_pkg::fill_latency_max = 90;
    for (int round = 0; round < 3; round++) begin
      hot = make_line(set, 700 + round);
      every.push_back(hot);
      do_op(0, OP_LOAD, hot);
      for (int write = 0; write < 5; write++) begin
        do_op(0, OP_STORE, hot);
        push_kind(0, OP_EVICT, hot);
        for (int core = 1; core < NUM_CORES; core++) begin
          line_t line = make_line(set, 800 + round * 32 + write * 4 + core);
          every.push_back(line);
          push_kind(core, (core == 2) ? OP_STORE : OP_LOAD, line);
          push_kind(core, OP_EVICT, line);
        end
        wait_all();
        do_op(0, OP_LOAD, hot);
      end
    end
    evict_all();

    read_back(every);
    $display("o2_migrate: %0d migrations", event_count[5] - migrations_before);
    expect_that(event_count[5] != migrations_before,
                "o2_migrate: no migration happened, so the swap case was not produced");
  endtask

  // O4: SAME-LINE READSHARED FROM SEVERAL CORES, THEN STORES
  task automatic test_o4();
    /*verilator no_inline_task*/
    send_percent = 100;
    tb_bank_pkg::fill_latency_min = 60;
    tb_bank_pkg::fill_latency_max = 60;
    for (int round = 0; round < 8; round++) begin
      int cores = (round % 2 == 0) ? 2 : 4;
      line_t x = make_line(round, 900 + round);
      int unsigned snooped = 0;
      int grants_s = 0;
      int grants_e = 0;
      for (int core = 0; core < cores; core++) push_kind(core, OP_LOAD, x);
      for (int core = 0; core < cores; core++) wait_core(core);
      for (int core = 0; core < cores; core++) begin
        if (snoops_to.exists(key(core, x))) snooped += snoops_to[key(core, x)];
        if (last_grant[core] == GRANT_S) grants_s++;
        if (last_grant[core] == GRANT_E) grants_e++;
      end
      $display("o4: %0d cores read line %h together: %0d S, %0d E, %0d snoops, %0d memory reads",
               cores, x, grants_s, grants_e, snooped, memory_reads(x));
      // One memory read and no snoop means every target was answered by the same fill.
      if (snooped == 0 && tb_bank_pkg::reads_of.exists(x) && tb_bank_pkg::reads_of[x] == 1)
        expect_that(grants_e == 0, $sformatf("o4: merged fill of %h granted E", x));
      expect_that(grants_e <= 1, $sformatf("o4: %0d cores granted E on %h", grants_e, x));

      for (int core = 0; core < cores; core++) push_kind(core, OP_STORE, x);
      wait_all();
      for (int core = 0; core < cores; core++) push_kind(core, OP_LOAD, x);
      wait_all();
      evict_all();
    end
  endtask

  // O5: WRITEBACK CROSSING SNPSHARED
  task automatic test_o5();
    /*verilator no_inline_task*/
    int unsigned crossings = 0;
    send_percent = 100;
    for (int offset = -2; offset <= 4; offset++) begin
      line_t x = make_line(7, 1100 + offset + 2);
      int unsigned answers_before;
      do_op(0, OP_STORE, x);
      answers_before = buffer_answers;
      if (offset >= 0) begin
        push_kind(1, OP_LOAD, x);
        tick(offset);
        push_kind(0, OP_EVICT, x);
      end else begin
        push_kind(0, OP_EVICT, x);
        tick(-offset);
        push_kind(1, OP_LOAD, x);
      end
      wait_all();
      if (buffer_answers != answers_before) crossings++;
      $display("o5: offset %0d, snoop answered from the write-back buffer: %0d", offset,
               buffer_answers != answers_before);
      // Core 0 is quiet for x now, so any snoop to it for x fails in the monitor.
      do_op(1, OP_STORE, x);
      do_op(1, OP_EVICT, x);
      do_op(1, OP_STORE, x);
      do_op(2, OP_LOAD, x);
      do_op(3, OP_STORE, x);
      evict_all();
    end
    expect_that(crossings != 0, "o5: no WriteBack crossed a snoop, so the case was not produced");
  endtask

  // RANDOM TRAFFIC
  task automatic random_footprint(output line_t footprint[$]);
    /*verilator no_inline_task*/
    int unsigned tags;
    if (SETS <= 16) begin
      tags = 14;
      footprint_of('{1, 5, 9, 2}, tags, footprint);
    end else begin
      tags = 20;
      footprint_of('{3, 3 + SETS / 4, 3 + SETS / 2, 7}, tags, footprint);
    end
  endtask

  task automatic test_random();
    /*verilator no_inline_task*/
    line_t footprint[$];
    int unsigned operations = 4000;
    void'($value$plusargs("ops=%d", operations));
    tb_bank_pkg::fill_latency_min = 10;
    tb_bank_pkg::fill_latency_max = 80;
    tb_bank_pkg::done_latency_min = 4;
    tb_bank_pkg::done_latency_max = 60;
    tb_bank_pkg::rd_ready_percent = 75;
    tb_bank_pkg::wr_ready_percent = 75;
    random_footprint(footprint);
    random_traffic(operations, footprint, 60);
    wait_all();
    evict_all();
    read_back(footprint);

    // the footprint is sized so that these happen, so none of them means the run missed its aim
    expect_that(tb_bank_pkg::total_writes != 0, "random: no dirty line left the bank");
    expect_that(array_stalls != 0, "random: P0 never waited for a single-port array");
    $display("random: %0d passes, %0d cycles held for an array port (%0.1f%% of pass and held cycles), %0d held for the event FIFO",
             p0_passes, array_stalls, 100.0 * real'(array_stalls) / real'(p0_passes + array_stalls),
             place_stalls);
    if (SETS <= 16)
      expect_that(event_count[7] != 0, "random: no snoop-filter back-invalidation happened");
  endtask

  // RESET IN MID-TRAFFIC
  task automatic test_reset();
    /*verilator no_inline_task*/
    line_t footprint[$];
    line_t first;
    int unsigned operations = 1500;
    void'($value$plusargs("ops=%d", operations));
    random_footprint(footprint);
    for (int round = 0; round < 3; round++) begin
      random_traffic(operations, footprint, 70);
      tick(below(40));
      $display("reset: asserted at cycle %0d with %0d requests outstanding", cycle,
               outstanding.size());
      rst_n = 0;
      clear_models();
      foreach (golden[line]) golden[line] = memory_line(line);
      foreach (version[line]) version[line]++;
      tick(3 + below(5));
      send_percent = 100;
      first = footprint[below(footprint.size())];
      push_kind(round % NUM_CORES, OP_LOAD, first);
      rst_n = 1;
      wait_core(round % NUM_CORES);
      expect_that(last_sent[round%NUM_CORES] == ready_cycle,
                  $sformatf("reset: first request sampled at cycle %0d, bank_ready first seen at %0d",
                            last_sent[round%NUM_CORES], ready_cycle));
      $display("reset: bank_ready at cycle %0d, first ReadShared of %h sampled in that cycle",
               ready_cycle, first);
      send_percent = 85;
    end
    random_traffic(operations, footprint, 60);
    wait_all();
    evict_all();
    read_back(footprint);
  endtask

  // IDLE LATENCY
  task automatic test_latency();
    /*verilator no_inline_task*/
    longint unsigned worst_sram = 0;
    longint unsigned worst_mram = 0;
    msg_ready_percent = 100;
    send_percent = 100;
    answer_delay_max = 0;
    for (int round = 0; round < 4; round++) begin
      line_t x = make_line(10 + round, 77);
      line_t y = make_line(20 + round, 78);

      do_op(0, OP_STORE, x);
      do_op(0, OP_EVICT, x);
      do_op(1, OP_LOAD, y);
      do_op(1, OP_EVICT, y);
      tick(400);

      mark_events();
      do_op(0, OP_LOAD, x);
      $display("latency: SRAM read hit of %h, msg_valid %0d cycles after req_valid", x,
               last_latency[0]);
      expect_that(events_since(EV_READ_HIT_SRAM) == 1,
                  $sformatf("latency: read of %h was not a single SRAM hit (%0d SRAM, %0d MRAM hits)",
                            x, events_since(EV_READ_HIT_SRAM), events_since(EV_READ_HIT_MRAM)));
      if (last_latency[0] > worst_sram) worst_sram = last_latency[0];
      tick(50);

      mark_events();
      do_op(1, OP_LOAD, y);
      $display("latency: MRAM read hit of %h, msg_valid %0d cycles after req_valid", y,
               last_latency[1]);
      expect_that(events_since(EV_READ_HIT_MRAM) == 1,
                  $sformatf("latency: read of %h was not a single MRAM hit (%0d SRAM, %0d MRAM hits)",
                            y, events_since(EV_READ_HIT_SRAM), events_since(EV_READ_HIT_MRAM)));
      if (last_latency[1] > worst_mram) worst_mram = last_latency[1];
      evict_all();
      tick(50);
    end
    $display("latency: worst SRAM read hit %0d cycles (limit 6), worst MRAM read hit %0d cycles (limit 20)",
             worst_sram, worst_mram);
    expect_that(worst_sram <= 6, $sformatf("latency: SRAM read hit took %0d cycles", worst_sram));
    expect_that(worst_mram <= 20, $sformatf("latency: MRAM read hit took %0d cycles", worst_mram));
  endtask

  // WAY MASKS
  task automatic test_masks();
    /*verilator no_inline_task*/
    line_t x = make_line(4, 31);
    line_t y = make_line(4, 32);
    line_t z = make_line(4, 33);
    line_t footprint[$];
    int unsigned reads_before;
    send_percent = 100;

    cfg.sram_way_mask[0] = '0;
    cfg.mram_way_mask[1] = '0;
    cfg.sram_way_mask[2] = '0;
    cfg.mram_way_mask[2] = '0;
    tick(2);

    do_op(0, OP_STORE, x);
    do_op(0, OP_EVICT, x);
    tick(300);
    mark_events();
    do_op(0, OP_LOAD, x);
    expect_that(events_since(EV_READ_HIT_MRAM) == 1 && events_since(EV_READ_HIT_SRAM) == 0,
                $sformatf("masks: core 0 has no SRAM ways, yet its line %h was not an MRAM hit", x));

    do_op(1, OP_LOAD, y);
    do_op(1, OP_EVICT, y);
    tick(300);
    mark_events();
    do_op(1, OP_LOAD, y);
    expect_that(events_since(EV_READ_HIT_SRAM) == 1 && events_since(EV_READ_HIT_MRAM) == 0,
                $sformatf("masks: core 1 has no MRAM ways, yet its line %h was not an SRAM hit", y));

    mark_events();
    do_op(2, OP_LOAD, z);
    expect_that(events_since(EV_BYPASS) >= 1,
                $sformatf("masks: core 2 has no ways, yet its fill of %h was not bypassed", z));
    do_op(2, OP_EVICT, z);
    tick(100);
    reads_before = tb_bank_pkg::reads_of.exists(z) ? tb_bank_pkg::reads_of[z] : 0;
    do_op(2, OP_LOAD, z);
    expect_that(tb_bank_pkg::reads_of.exists(z) && tb_bank_pkg::reads_of[z] == reads_before + 1,
                $sformatf("masks: bypassed line %h was found in the L2", z));
    evict_all();

    for (int core = 0; core < NUM_CORES; core++) begin
      cfg.sram_way_mask[core] = SRAM_WAYS'(1 << below(SRAM_WAYS));
      cfg.mram_way_mask[core] = MRAM_WAYS'(rng()) | MRAM_WAYS'(1);
    end
    cfg.mram_way_mask[3] = '0;
    tick(2);
    send_percent = 85;
    footprint_of('{4, 8}, 12, footprint);
    random_traffic(2000, footprint, 60);
    wait_all();
    evict_all();
    read_back(footprint);
  endtask

  // ILLEGAL REQUESTS AND POISON
  task automatic test_errors();
    /*verilator no_inline_task*/
    line_t x = make_line(9, 41);
    line_t y = make_line(9, 42);
    op_t op;
    send_percent = 100;

    do_op(0, OP_STORE, x);
    for (int code = 8; code < 16; code += 7) begin
      op = new_op(OP_RAW, x);
      op.raw_opcode = 4'(code);
      op.expect_error = 1;
      push(1, op);
      wait_core(1);
    end
    op = new_op(OP_ATOMIC, x);
    op.amo = amo_op_e'(10);
    op.expect_error = 1;
    push(1, op);
    wait_core(1);
    op = new_op(OP_ATOMIC, x);
    op.size64 = 1;
    op.offset = 4;
    op.expect_error = 1;
    push(2, op);
    wait_core(2);
    op = new_op(OP_ATOMIC, x);
    op.size64 = 0;
    op.offset = 2;
    op.expect_error = 1;
    push(3, op);
    wait_core(3);
    do_op(0, OP_LOAD, x);
    do_op(1, OP_LOAD, x);
    evict_all();

    tb_bank_pkg::fill_error_line = y;
    tb_bank_pkg::fill_error_armed = 1;
    poison_expected[y] = 1;
    do_op(1, OP_LOAD, y);
    expect_that(last_poison[1], $sformatf("errors: fill of %h with fill_error was not poisoned", y));
    tb_bank_pkg::fill_error_armed = 0;
    evict_all();
  endtask

  // MRAM DATA ERRORS
  localparam int EV_ECC_CORRECTED = 12;
  localparam int EV_ECC_UNCORRECTABLE = 13;

  function automatic int mram_macro(input int unsigned set);
    return BANK * 8 + int'(set % 4);
  endfunction

  function automatic logic [MRAM_ROW_W-1:0] random_flips(input int unsigned count);
    /*verilator no_inline_task*/
    logic [MRAM_ROW_W-1:0] mask = '0;
    while ($countones(mask) < count) mask[below(MRAM_ROW_W)] = 1'b1;
    return mask;
  endfunction

  // The way of a line is not visible at the ports, so every MRAM row of its set gets the same
  // flips. The model takes one stored flip per clock edge.
  task automatic flip_set_rows(input int unsigned set, input logic [MRAM_ROW_W-1:0] mask);
    /*verilator no_inline_task*/
    for (int way = 0; way < MRAM_WAYS; way++) begin
      bt_mram_inject_pkg::flip_stored(mram_macro(set), (set / 4) * MRAM_WAYS + way, mask);
      tick();
    end
    tick();
  endtask

  task automatic wait_mram_write(input int unsigned set, input longint previous, input string what);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    while (bt_mram_inject_pkg::writes_done[mram_macro(set)] == previous) begin
      if (cycle - start > 5000) fail($sformatf("refetch: no MRAM write of set %0d after %s", set, what));
      tick();
    end
    tick(20);
  endtask

  function automatic int unsigned memory_reads(input line_t line);
    return tb_bank_pkg::reads_of.exists(line) ? tb_bank_pkg::reads_of[line] : 0;
  endfunction

  // A clean MRAM line with the given number of flipped bits, read by a core that did not hold it.
  task automatic clean_line_flips(input int unsigned set, input int unsigned tag,
                                  input int unsigned flips);
    /*verilator no_inline_task*/
    line_t x = make_line(set, tag);
    longint writes_before = bt_mram_inject_pkg::writes_done[mram_macro(set)];
    logic [MRAM_ROW_W-1:0] mask = random_flips(flips);
    int unsigned reads_before;

    do_op(0, OP_LOAD, x);
    do_op(0, OP_EVICT, x);
    wait_mram_write(set, writes_before, $sformatf("the fill of %h", x));
    reads_before = memory_reads(x);
    flip_set_rows(set, mask);

    mark_events();
    do_op(1, OP_LOAD, x);
    $display("refetch: clean line %h with %0d flipped bits read back, %0d corrected, %0d uncorrectable, %0d memory reads",
             x, flips, events_since(EV_ECC_CORRECTED), events_since(EV_ECC_UNCORRECTABLE),
             memory_reads(x) - reads_before);
    expect_that(!last_poison[1], $sformatf("refetch: clean line %h with %0d flips was poisoned", x,
                                           flips));
    if (flips <= 2) begin
      expect_that(events_since(EV_ECC_CORRECTED) >= 1,
                  $sformatf("refetch: %0d flips in line %h were not counted as corrected", flips, x));
      expect_that(memory_reads(x) == reads_before,
                  $sformatf("refetch: line %h with %0d correctable flips was read from memory", x,
                            flips));
    end else begin
      expect_that(events_since(EV_ECC_UNCORRECTABLE) >= 1,
                  $sformatf("refetch: %0d flips in line %h were not seen as uncorrectable", flips, x));
      expect_that(memory_reads(x) == reads_before + 1,
                  $sformatf("refetch: clean line %h with an uncorrectable error was read %0d times from memory, not once",
                            x, memory_reads(x) - reads_before));
    end

    // the line again, from whichever copy the bank now holds
    do_op(1, OP_EVICT, x);
    tick(300);
    do_op(2, OP_LOAD, x);
    do_op(2, OP_EVICT, x);
  endtask

  task automatic test_refetch();
    /*verilator no_inline_task*/
    int unsigned set = 12;
    line_t z = make_line(set, 1300);
    longint writes_before;
    int unsigned reads_before;
    int unsigned poisoned_before;
    send_percent = 100;

    // clean lines, correctable then uncorrectable
    clean_line_flips(13, 1201, 1);
    clean_line_flips(14, 1202, 2);
    clean_line_flips(15, 1203, 3);
    clean_line_flips(9, 1204, 3);

    // dirty MRAM line, updated in place by a WriteBack
    writes_before = bt_mram_inject_pkg::writes_done[mram_macro(set)];
    do_op(0, OP_LOAD, z);
    wait_mram_write(set, writes_before, $sformatf("the fill of %h", z));
    do_op(0, OP_STORE, z);
    writes_before = bt_mram_inject_pkg::writes_done[mram_macro(set)];
    do_op(0, OP_EVICT, z);
    wait_mram_write(set, writes_before, $sformatf("the WriteBack of %h", z));
    reads_before = memory_reads(z);
    flip_set_rows(set, random_flips(3));

    poison_expected[z] = 1;
    do_op(1, OP_LOAD, z);
    expect_that(last_poison[1], $sformatf("refetch: dirty line %h with an uncorrectable error was not poisoned", z));
    do_op(2, OP_LOAD, z);
    expect_that(last_poison[2], $sformatf("refetch: second read of poisoned line %h had no poison", z));
    expect_that(memory_reads(z) == reads_before,
                $sformatf("refetch: dirty line %h was read from memory after its error", z));

    poisoned_before = poisoned_writes_of(z);
    do_op(3, OP_CLEAN_SHARED, z);
    expect_that(poisoned_writes_of(z) == poisoned_before + 1,
                $sformatf("refetch: write-back of poisoned line %h did not carry wr_poison", z));
    evict_all();
  endtask


  // Two clean lines with uncorrectable errors read back to back: the second reply waits for the
  // one refetch entry and is answered with data read again.
  task automatic test_refetch_busy();
    /*verilator no_inline_task*/
    line_t lines[4];
    int unsigned sets[4] = '{13, 14, 13, 15};
    int unsigned reads_before[4];
    longint writes_before;
    send_percent = 100;
    foreach (lines[i]) begin
      lines[i] = make_line(sets[i], 1401 + i);
      writes_before = bt_mram_inject_pkg::writes_done[mram_macro(sets[i])];
      do_op(0, OP_LOAD, lines[i]);
      do_op(0, OP_EVICT, lines[i]);
      wait_mram_write(sets[i], writes_before, $sformatf("the fill of %h", lines[i]));
    end

    // Every set gets three flips, the most the line code always detects. Four flips can decode
    // as a two-bit correction into another line, which is returned as corrected.
    flip_set_rows(13, random_flips(3));
    flip_set_rows(14, random_flips(3));
    flip_set_rows(15, random_flips(3));
    foreach (lines[i]) reads_before[i] = memory_reads(lines[i]);

    mark_events();
    foreach (lines[i]) push_kind(i, OP_LOAD, lines[i]);
    wait_all();
    $display("refetch_busy: %0d uncorrectable, memory reads %0d %0d %0d %0d",
             events_since(EV_ECC_UNCORRECTABLE), memory_reads(lines[0]) - reads_before[0],
             memory_reads(lines[1]) - reads_before[1], memory_reads(lines[2]) - reads_before[2],
             memory_reads(lines[3]) - reads_before[3]);
    foreach (lines[i]) begin
      expect_that(state_of(i, lines[i]) != ST_I, $sformatf("refetch_busy: core %0d has no copy", i));
      expect_that(memory_reads(lines[i]) == reads_before[i] + 1,
                  $sformatf("refetch_busy: line %h was read %0d times from memory, not once",
                            lines[i], memory_reads(lines[i]) - reads_before[i]));
    end
    expect_that(events_since(EV_ECC_UNCORRECTABLE) >= 4,
                "refetch_busy: fewer than four uncorrectable reads were seen");

    // the same line read by two cores in the same cycles
    foreach (lines[i]) push_kind(i, OP_EVICT, lines[i]);
    wait_all();
    tick(300);
    do_op(0, OP_LOAD, lines[0]);
    do_op(0, OP_EVICT, lines[0]);
    tick(300);
    flip_set_rows(13, random_flips(3));
    push_kind(1, OP_LOAD, lines[0]);
    push_kind(2, OP_LOAD, lines[0]);
    wait_all();
    evict_all();
    read_back('{lines[0], lines[1], lines[2], lines[3]});
  endtask

  // PREFETCHES
  // A prefetch takes an input-queue slot and its credit like any request, and gets no message.
  task automatic send_prefetch(input int core, input line_t line);
    /*verilator no_inline_task*/
    bank_req_t req = '0;
    req.core = CORE_W'(core);
    req.opcode = REQ_READ_SHARED;
    req.id = '0;
    req.addr = {line, 6'b0};
    req.pc = PC_W'(rng());
    req.prefetch = 1'b1;
    send_queue[core].push_back(req);
  endtask

  task automatic wait_credits();
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    for (int core = 0; core < NUM_CORES; core++) begin
      while (send_queue[core].size() != 0 || credits[core] != INPUT_QUEUE_DEPTH) begin
        if (cycle - start > 5000) fail($sformatf("prefetch: core %0d credits did not return", core));
        tick();
      end
    end
  endtask

  // The line's memory reads, and every message to any core, across one quiet prefetch.
  task automatic prefetch_alone(input int core, input line_t line, input int unsigned reads,
                                input string what);
    /*verilator no_inline_task*/
    int unsigned messages_before[NUM_CORES] = messages_to;
    int unsigned reads_before = memory_reads(line);
    send_prefetch(core, line);
    wait_credits();
    tick(200);
    for (int c = 0; c < NUM_CORES; c++)
      expect_that(messages_to[c] == messages_before[c],
                  $sformatf("prefetch: %s of %h sent %0d messages to core %0d", what, line,
                            messages_to[c] - messages_before[c], c));
    expect_that(memory_reads(line) == reads_before + reads,
                $sformatf("prefetch: %s of %h made %0d memory reads, expected %0d", what, line,
                          memory_reads(line) - reads_before, reads));
    $display("prefetch: %s of %h, %0d memory reads, no message", what, line,
             memory_reads(line) - reads_before);
  endtask

  // Reuse class of the latest access event, which the demand read just sent.
  function automatic reuse_e last_access_reuse();
    /*verilator no_inline_task*/
    for (int i = place_log.size() - 1; i >= 0; i--)
      if (!place_log[i].eviction) return place_log[i].reuse;
    fail("prefetch: no access event reached the predictor");
    return REUSE_SHORT;
  endfunction

  int unsigned prefetch_merges = 0;

  always @(posedge clk)
    if (rst_n && dut.p4.pass.valid && dut.p4.pass.prefetch
        && dut.q_mshr_cmd.cmd == bt_bank_pkg::MSHR_CMD_MERGE)
      prefetch_merges++;

  task automatic test_prefetch();
    /*verilator no_inline_task*/
    line_t in_l2 = make_line(3, 1401);
    line_t in_filter = make_line(4, 1402);
    line_t missed = make_line(5, 1403);
    line_t merged = make_line(6, 1404);
    line_t unique_line = make_line(7, 1405);
    line_t own = make_line(8, 1406);
    int unsigned messages_before[NUM_CORES];
    int unsigned merges_before;
    send_percent = 100;
    reserve_id0 = 1;
    event_ready_percent = 100;

    // hit in the L2
    do_op(0, OP_LOAD, in_l2);
    do_op(0, OP_EVICT, in_l2);
    tick(100);
    prefetch_alone(1, in_l2, 0, "L2 hit");

    // listed in the snoop filter only: core 2 has no ways, so its fill bypasses the L2
    cfg.sram_way_mask[2] = '0;
    cfg.mram_way_mask[2] = '0;
    tick(2);
    do_op(2, OP_LOAD, in_filter);
    cfg.sram_way_mask[2] = '1;
    cfg.mram_way_mask[2] = '1;
    tick(2);
    prefetch_alone(1, in_filter, 0, "snoop-filter hit");
    do_op(2, OP_EVICT, in_filter);

    // miss: the fill allocates silently, and the first demand read hits and trains as long
    prefetch_alone(0, missed, 1, "miss");
    mark_events();
    do_op(1, OP_LOAD, missed);
    expect_that(memory_reads(missed) == 1,
                $sformatf("prefetch: demand read of prefetched %h went to memory", missed));
    expect_that(events_since(EV_READ_HIT_MRAM) + events_since(EV_READ_HIT_SRAM) == 1,
                $sformatf("prefetch: demand read of prefetched %h was not a hit", missed));
    tick(20);
    expect_that(last_access_reuse() == REUSE_LONG,
                $sformatf("prefetch: first hit on prefetched %h trained as %s, not long", missed,
                          last_access_reuse().name()));
    do_op(2, OP_LOAD, missed);
    tick(20);
    expect_that(last_access_reuse() != REUSE_LONG,
                $sformatf("prefetch: second hit on %h still trained as long", missed));

    // merge into a demand ReadShared miss
    tb_bank_pkg::fill_latency_min = 150;
    tb_bank_pkg::fill_latency_max = 150;
    messages_before = messages_to;
    merges_before = prefetch_merges;
    push_kind(1, OP_LOAD, merged);
    tick(40);
    send_prefetch(0, merged);
    wait_core(1);
    wait_credits();
    tick(50);
    expect_that(prefetch_merges == merges_before + 1,
                $sformatf("prefetch: prefetch of %h did not merge into the read miss", merged));
    expect_that(messages_to[0] == messages_before[0],
                $sformatf("prefetch: merged prefetch of %h sent a message to core 0", merged));
    expect_that(messages_to[1] == messages_before[1] + 1,
                $sformatf("prefetch: core 1 got %0d messages for its read of %h",
                          messages_to[1] - messages_before[1], merged));
    expect_that(last_grant[1] == GRANT_E,
                $sformatf("prefetch: lone demand reader of %h got %s, not E", merged,
                          last_grant[1].name()));
    expect_that(memory_reads(merged) == 1,
                $sformatf("prefetch: merged line %h was read %0d times", merged,
                          memory_reads(merged)));

    // conflicts: a ReadUnique miss, and the prefetching core's own read miss
    messages_before = messages_to;
    push_kind(1, OP_STORE, unique_line);
    push_kind(2, OP_LOAD, own);
    tick(40);
    send_prefetch(0, unique_line);
    send_prefetch(2, own);
    wait_core(1);
    wait_core(2);
    wait_credits();
    tick(50);
    expect_that(messages_to[0] == messages_before[0],
                $sformatf("prefetch: conflicting prefetch of %h sent a message to core 0",
                          unique_line));
    expect_that(messages_to[2] == messages_before[2] + 1,
                $sformatf("prefetch: core 2 got %0d messages for one read of %h",
                          messages_to[2] - messages_before[2], own));
    expect_that(memory_reads(unique_line) == 1 && memory_reads(own) == 1,
                "prefetch: a conflicting prefetch made its own memory read");
    expect_that(prefetch_merges == merges_before + 1,
                "prefetch: a conflicting prefetch merged into an MSHR");

    tb_bank_pkg::fill_latency_min = 20;
    tb_bank_pkg::fill_latency_max = 60;
    evict_all();
    read_back('{in_l2, in_filter, missed, merged, unique_line, own});
  endtask

  // WRITE HITS
  // A taken WriteBack counts as a write hit in the region it hits.
  localparam int EV_WRITE_HIT_SRAM = 2;
  localparam int EV_WRITE_HIT_MRAM = 3;

  task automatic test_write_hits();
    /*verilator no_inline_task*/
    line_t x = make_line(6, 1601);
    line_t y = make_line(7, 1602);
    int unsigned crossings = 0;
    send_percent = 100;

    do_op(0, OP_STORE, x);
    mark_events();
    do_op(0, OP_EVICT, x);
    expect_that(events_since(EV_WRITE_HIT_SRAM) == 1 && events_since(EV_WRITE_HIT_MRAM) == 0,
                $sformatf("write_hits: WriteBack of SRAM line %h counted %0d SRAM and %0d MRAM write hits",
                          x, events_since(EV_WRITE_HIT_SRAM), events_since(EV_WRITE_HIT_MRAM)));

    do_op(1, OP_LOAD, y);
    expect_that(last_grant[1] == GRANT_E, $sformatf("write_hits: lone read of %h got %s", y,
                                                    last_grant[1].name()));
    do_op(1, OP_STORE, y);
    mark_events();
    do_op(1, OP_EVICT, y);
    expect_that(events_since(EV_WRITE_HIT_MRAM) == 1 && events_since(EV_WRITE_HIT_SRAM) == 0,
                $sformatf("write_hits: WriteBack of MRAM line %h counted %0d SRAM and %0d MRAM write hits",
                          y, events_since(EV_WRITE_HIT_SRAM), events_since(EV_WRITE_HIT_MRAM)));
    read_back('{x, y});
    evict_all();

    // A WriteBack that crosses a SnpShared is dropped and counts no write hit, and neither does
    // the snoop data written into the L2 copy.
    for (int offset = 0; offset <= 6; offset++) begin
      line_t z = make_line(8, 1610 + offset);
      int unsigned snoops_before;
      int unsigned hits;
      bit snooped;
      do_op(2, OP_LOAD, z);
      do_op(2, OP_STORE, z);
      snoops_before = snoops_to.exists(key(2, z)) ? snoops_to[key(2, z)] : 0;
      mark_events();
      push_kind(3, OP_LOAD, z);
      tick(offset);
      push_kind(2, OP_EVICT, z);
      wait_all();
      snooped = (snoops_to.exists(key(2, z)) ? snoops_to[key(2, z)] : 0) != snoops_before;
      hits = events_since(EV_WRITE_HIT_SRAM) + events_since(EV_WRITE_HIT_MRAM);
      $display("write_hits: offset %0d, core 2 snooped %0d, %0d write hits", offset, snooped,
               hits);
      expect_that(hits == (snooped ? 0 : 1),
                  $sformatf("write_hits: %0d write hits for line %h, whose WriteBack was %s", hits,
                            z, snooped ? "dropped" : "taken"));
      if (snooped) crossings++;
      evict_all();
    end
    expect_that(crossings != 0, "write_hits: no WriteBack was dropped after a snoop");
  endtask

  // PREDICTOR EVENT FIFO STALL
  // With the predictor refusing events the FIFO fills, P0 stops and counts each held cycle.
  task automatic test_stalls();
    /*verilator no_inline_task*/
    int unsigned passes_before;
    int unsigned stalls_before;
    send_percent = 100;
    event_ready_percent = 0;
    for (int i = 0; i < 24; i++) push_kind(i % NUM_CORES, OP_LOAD, make_line(i % SETS, 1500 + i));
    tick(400);
    passes_before = p0_passes;
    stalls_before = place_stalls;
    tick(200);
    $display("stalls: %0d passes and %0d event-FIFO stalls in 200 cycles with the predictor stopped",
             p0_passes - passes_before, place_stalls - stalls_before);
    expect_that(p0_passes == passes_before,
                "stalls: passes entered P0 while the predictor event FIFO was full");
    expect_that(place_stalls - stalls_before == 200,
                $sformatf("stalls: %0d of 200 held cycles counted as event-FIFO stalls",
                          place_stalls - stalls_before));
    event_ready_percent = 100;
    wait_all();
    evict_all();
  endtask

  task automatic run_test(input string name);
    /*verilator no_inline_task*/
    start_bank();
    case (name)
      "smoke": test_smoke();
      "o1_write": test_o1_write();
      "o1_snoop": test_o1_snoop();
      "o1_mram": test_o1_mram();
      "o2": test_o2();
      "o2_migrate": test_o2_migrate();
      "o4": test_o4();
      "o5": test_o5();
      "random": test_random();
      "reset": test_reset();
      "latency": test_latency();
      "masks": test_masks();
      "errors": test_errors();
      "refetch": test_refetch();
      "refetch_busy": test_refetch_busy();
      "prefetch": test_prefetch();
      "stalls": test_stalls();
      "write_hits": test_write_hits();
      "migrate_swap": test_migrate_swap();
      "migrate_demote": test_migrate_demote();
      "migrate_demote_read": test_migrate_demote_read();
      "migrate_snoop": test_migrate_snoop();
      "migrate_verify": test_migrate_verify();
      "migrate_retire": test_migrate_retire();
      "migrate_setway": test_migrate_setway();
      "migrate_fill_busy": test_migrate_fill_busy();
      "migrate_backinv": test_migrate_backinv();
      "pwr_idle": test_pwr_idle();
      "pwr_pairs": test_pwr_pairs();
      "pwr_step_replay": test_pwr_step_replay();
      "pwr_drain_busy": test_pwr_drain_busy();
      "bound_maint": test_bound_maint();
      "bypass_writeback": test_bypass_writeback();
      "poison_hit": test_poison_hit();
      "pwr_quiesce": test_pwr_quiesce();
      "pwr_sf_empty": test_pwr_sf_empty();
      "pwr_steps": test_pwr_steps();
      "pwr_tags": test_pwr_tags();
      "maint_ops": test_maint_ops();
      "maint_addr": test_maint_addr();
      "maint_flush": test_maint_flush();
      "scrub": test_scrub();
      "cover": test_cover();
      "scrub_gated": test_scrub_gated();
      "race_scrub_backinv": test_race_scrub_backinv();
      "copies_scrub_snoop": test_copies_scrub_snoop();
      "copies_scrub_step": test_copies_scrub_step();
      "copies_scrub_fill": test_copies_scrub_fill();
      "copies_atomic_store": test_copies_atomic_store();
      "copies_atomic_snoop": test_copies_atomic_snoop();
      "copies_atomic_maint": test_copies_atomic_maint();
      "copies_mshr_snoop": test_copies_mshr_snoop();
      "copies_mshr_maint": test_copies_mshr_maint();
      "copies_evict_maint": test_copies_evict_maint();
      "copies_evict_backinv": test_copies_evict_backinv();
      "copies_mshr_backinv": test_copies_mshr_backinv();
      "copies_scrub_demote": test_copies_scrub_demote();
      "copies_refetch_write": test_copies_refetch_write();
      "copies_evict_setway": test_copies_evict_setway();
      "mramc_demote_merge": test_mramc_demote_merge();
      "read_evict": test_read_evict();
      "p5": test_p5();
      "p5_demote_error": test_p5_demote_error();
      "p5_migrate_order": test_p5_migrate_order();
      "p5_demote_queued": test_p5_demote_queued();
      "reserved_way_sram": test_reserved_way_sram();
      "reserved_way_mram": test_reserved_way_mram();
      "poison_demote_read": test_poison_demote_read();
      "clean_poison": test_clean_poison();
      "wake_writeback": test_wake_writeback();
      "wake_read_unique": test_wake_read_unique();
      "train_read_unique": test_train_read_unique();
      "train_clean_unique": test_train_clean_unique();
      "evict_clean_invalid": test_evict_clean_invalid();
      "evict_clean_invalid_snoop": test_evict_clean_invalid_snoop();
      "evict_retire": test_evict_retire();
      "evict_refetch": test_evict_refetch();
      "evict_snoop_hit_reused": test_evict_snoop_hit_reused();
      "maint_gated": test_maint_gated();
      "evict_scrub_drop": test_evict_scrub_drop();
      "move_reused": test_move_reused();
      "evict_demote_drop": test_evict_demote_drop();
      default: fail($sformatf("unknown test %s", name));
    endcase
    wait_all();
  endtask
