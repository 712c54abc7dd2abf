  // MIGRATION TESTS
  // Counter positions in counter order, see event_vector.
  localparam int EV_DEMAND_MISS = 4;
  localparam int EV_MIGRATION = 10;

  int unsigned swap_requests = 0;
  int unsigned demote_requests = 0;
  int unsigned retirements = 0;
  longint unsigned migrate_idle_cycle = 0;  // last cycle the engine became idle
  bit give_up_armed = 0;  // drop the write-queue threshold to 0 at the next demotion
  bit idle_last = 1;
  bit last_swap_cold_valid = 0;
  int unsigned last_swap_sram_way = 0;
  line_t watch_line = '0;
  bit watch_in_swap = 0;  // a core pass of watch_line reached P4 while a migration was in flight
  bit swap_threshold_armed = 0;  // drop the write-queue threshold to 0 at the next swap
  int unsigned watch_snoops = 0;  // snoops of watch_line sent while a migration was in flight
  int unsigned backinv_in_swap = 0;  // back-invalidations while a migration was in flight

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_pipe.u_migrate.mig_if.req_valid && dut.u_pipe.u_migrate.mig_if.req_ready) begin
        if (dut.u_pipe.u_migrate.mig_if.req_demote) demote_requests++;
        else begin
          swap_requests++;
          last_swap_cold_valid = dut.u_pipe.u_migrate.mig_if.req_cold_valid;
          last_swap_sram_way = int'(dut.u_pipe.u_migrate.mig_if.req_sram_way);
          if (swap_threshold_armed) begin
            cfg.wq_threshold = 5'd0;
            swap_threshold_armed = 0;
          end
        end
      end
      if (dut.p4.pass.valid && dut.p4.pass.source == bt_bank_pkg::SOURCE_CORE && dut.p4.pass.line == watch_line
          && !dut.u_pipe.u_migrate.mig_if.idle) begin
        watch_in_swap = 1;
      end
      if (!dut.u_pipe.u_migrate.mig_if.idle) begin
        for (int core = 0; core < NUM_CORES; core++) begin
          if (port_if.msg_valid[core] && port_if.msg_ready[core] && port_if.msg[core].is_snoop
              && port_if.msg[core].line_addr == watch_line) begin
            watch_snoops++;
          end
        end
        if (events.back_invalidation) backinv_in_swap++;
      end
      if (give_up_armed && dut.u_pipe.u_migrate.mig_if.req_valid
        && dut.u_pipe.u_migrate.mig_if.req_demote) begin
        cfg.wq_threshold = 5'd0;
        give_up_armed = 0;
      end
      if (dut.mram_if.retire_valid && dut.mram_if.retire_ready) retirements++;
      if (dut.u_pipe.u_migrate.mig_if.idle && !idle_last) migrate_idle_cycle = cycle;
      idle_last = dut.u_pipe.u_migrate.mig_if.idle;
    end
  end

  task automatic wait_migrate_idle();
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    tick();
    while (!dut.u_pipe.u_migrate.mig_if.idle) begin
      if (cycle - start > 20000) fail("migrate: the engine did not become idle");
      tick();
    end
    // the migration event of the last commit is counted at the next edge
    tick(2);
  endtask

  // Queued MRAM writes finish some time after the write-back that queued them is answered.
  task automatic wait_failures_used(input int unsigned set, input string what);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    while (bt_mram_inject_pkg::fail_writes[mram_macro(set)] != 0) begin
      if (cycle - start > 5000) fail($sformatf("%s: the injected verify failures were not used", what));
      tick();
    end
  endtask

  task automatic wait_migrate_busy(input string what);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    while (dut.u_pipe.u_migrate.mig_if.idle) begin
      if (cycle - start > 2000) fail($sformatf("%s: no migration started", what));
      tick();
    end
  endtask

  // One write hit: the core reads the line, writes a word and writes it back.
  task automatic write_round(input int core, input line_t line);
    /*verilator no_inline_task*/
    do_op(core, OP_LOAD, line);
    do_op(core, OP_STORE, line);
    do_op(core, OP_EVICT, line);
  endtask

  // Lines written by a core and written back, so they sit dirty and reused in SRAM.
  task automatic fill_sram(input int core, input int unsigned set, input int unsigned first,
                           output line_t lines[$]);
    /*verilator no_inline_task*/
    lines.delete();
    for (int i = 0; i < SRAM_WAYS; i++) begin
      lines.push_back(make_line(set, first + i));
      do_op(core, OP_STORE, lines[i]);
      do_op(core, OP_EVICT, lines[i]);
    end
  endtask

  function automatic int unsigned writes_one(input line_t line);
    return tb_bank_pkg::writes_of.exists(line) ? tb_bank_pkg::writes_of[line] : 0;
  endfunction

  function automatic int unsigned writes_to(input line_t lines[$]);
    int unsigned total = 0;
    foreach (lines[i]) total += writes_one(lines[i]);
    return total;
  endfunction

  // SWAP
  // Write hits in MRAM count up to MIGRATE_THRESHOLD (3), and the third swaps the line with an
  // SRAM partner. Afterwards the hot line is read from SRAM and exactly one of the partners from
  // MRAM, and more writes of the line in SRAM migrate nothing.
  task automatic test_migrate_swap();
    /*verilator no_inline_task*/
    send_percent = 100;
    for (int round = 0; round < 2; round++) begin
      int unsigned set = 3 + 4 * round;
      line_t hot = make_line(set, 2100 + round);
      line_t cold[$];
      line_t every[$];
      fill_sram(1, set, 2200 + 8 * round, cold);
      mark_events();
      write_round(0, hot);
      write_round(0, hot);
      wait_migrate_idle();
      expect_that(events_since(EV_MIGRATION) == 0, $sformatf(
                  "migrate_swap: %h migrated after two write hits", hot));
      write_round(0, hot);
      wait_migrate_idle();
      expect_that(
          events_since(EV_MIGRATION) == 1, $sformatf(
          "migrate_swap: %0d migrations of %h after three write hits", events_since(EV_MIGRATION), hot
          ));

      mark_events();
      do_op(2, OP_LOAD, hot);
      expect_that(events_since(EV_READ_HIT_SRAM) == 1 && events_since(EV_READ_HIT_MRAM) == 0,
                  $sformatf("migrate_swap: read of %h after its swap was not an SRAM hit", hot));
      mark_events();
      foreach (cold[i]) do_op(3, OP_LOAD, cold[i]);
      $display("migrate_swap: set %0d, partners read back with %0d SRAM and %0d MRAM hits", set,
               events_since(EV_READ_HIT_SRAM), events_since(EV_READ_HIT_MRAM));
      expect_that(events_since(EV_READ_HIT_SRAM) == SRAM_WAYS - 1 && events_since(EV_READ_HIT_MRAM
                  ) == 1, "migrate_swap: the partners are not three in SRAM and one in MRAM");
      evict_all();

      mark_events();
      repeat (4) write_round(0, hot);
      wait_migrate_idle();
      expect_that(events_since(EV_MIGRATION) == 0, $sformatf(
                  "migrate_swap: write hits of %h in SRAM migrated it", hot));
      every = cold;
      every.push_back(hot);
      read_back(every);
      evict_all();
    end
    expect_that(swap_requests == 2, $sformatf(
                "migrate_swap: %0d swaps taken, expected 2", swap_requests));
  endtask

  // DEMOTION
  // A store that allocates in SRAM pushes out a reused SRAM line, which moves to MRAM without a
  // memory write. With the queue threshold dropped to 0 at the request, the commit waits 512
  // cycles and the demotion is given up: a dirty line goes to memory, a clean one is dropped.
  task automatic demote_and_check(input int unsigned set, input line_t live[$], input bit give_up,
                                  input bit dirty, input string what);
    /*verilator no_inline_task*/
    line_t newcomer = make_line(set, 2400 + set);
    int unsigned writes_before = writes_to(live);
    int unsigned line_writes[line_t];
    int unsigned requests_before = demote_requests;
    foreach (live[i]) line_writes[live[i]] = writes_one(live[i]);
    mark_events();
    give_up_armed = give_up;
    do_op(2, OP_STORE, newcomer);
    wait_migrate_idle();
    give_up_armed = 0;
    cfg.wq_threshold = 5'd12;
    tick(2);
    expect_that(demote_requests == requests_before + 1, $sformatf(
                "migrate_demote: %s, %0d demotions asked for", what, demote_requests - requests_before
                ));
    expect_that(events_since(EV_MIGRATION) == (give_up ? 0 : 1), $sformatf(
                "migrate_demote: %s, %0d migrations", what, events_since(EV_MIGRATION)));
    expect_that(writes_to(live) == writes_before + ((give_up && dirty) ? 1 : 0), $sformatf(
                "migrate_demote: %s, %0d memory writes of the live lines",
                what,
                writes_to(
                    live
                ) - writes_before
                ));
    foreach (live[i]) begin
      if (writes_one(live[i]) != line_writes[live[i]])
        expect_that(memory_line(live[i]) === golden_line(live[i]), $sformatf(
                    "migrate_demote: %s, memory copy of %h is stale", what, live[i]));
    end

    mark_events();
    foreach (live[i]) do_op(3, OP_LOAD, live[i]);
    $display("migrate_demote: %s, live lines read back with %0d SRAM hits, %0d MRAM hits, %0d misses",
             what, events_since(EV_READ_HIT_SRAM), events_since(EV_READ_HIT_MRAM), events_since(
             EV_DEMAND_MISS));
    if (give_up)
      expect_that(events_since(EV_DEMAND_MISS) == 1, $sformatf(
                  "migrate_demote: %s, the given-up line is still in the L2", what));
    else
      expect_that(events_since(EV_DEMAND_MISS) == 0 && events_since(EV_READ_HIT_MRAM) == 1, $sformatf(
                  "migrate_demote: %s, the demoted line is not an MRAM hit", what));
    evict_all();
    live.push_back(newcomer);
    read_back(live);
    evict_all();
  endtask

  task automatic test_migrate_demote();
    /*verilator no_inline_task*/
    line_t live[$];
    send_percent = 100;
    fill_sram(1, 5, 2300, live);
    demote_and_check(5, live, 0, 1, "dirty line kept");
    fill_sram(1, 9, 2320, live);
    demote_and_check(9, live, 1, 1, "dirty line given up");

    // clean reused SRAM lines: core 1 has no MRAM way, so its reads fill SRAM
    live.delete();
    cfg.mram_way_mask[1] = '0;
    for (int i = 0; i < SRAM_WAYS; i++) begin
      live.push_back(make_line(13, 2340 + i));
      do_op(1, OP_LOAD, live[i]);
      do_op(1, OP_EVICT, live[i]);
      do_op(3, OP_LOAD, live[i]);
      do_op(3, OP_EVICT, live[i]);
    end
    cfg.mram_way_mask[1] = '1;
    demote_and_check(13, live, 1, 0, "clean line given up");
  endtask

  // READ OF A DEMOTED LINE FROM ITS BUFFER
  // The commit of a demotion is held back by a threshold of 0 while another core reads the
  // four live lines of the set. The demoted one is served from the buffer with grant E, so the
  // commit must write its state from the snoop filter (M, one exclusive holder), which the bank
  // checker asserts. A read of every line by a third core then snoops the holder.
  task automatic test_migrate_demote_read();
    /*verilator no_inline_task*/
    int unsigned set = 11;
    line_t live[$];
    line_t newcomer = make_line(set, 2460);
    int reads_from;
    int read_events = 0;
    int expected_sigs[int];
    send_percent = 100;
    fill_sram(1, set, 2440, live);
    give_up_armed = 1;
    do_op(2, OP_STORE, newcomer);
    wait_migrate_busy("migrate_demote_read");
    mark_events();
    reads_from = place_log.size();
    foreach (live[i]) do_op(3, OP_LOAD, live[i]);
    $display("migrate_demote_read: %0d SRAM hits, %0d MRAM hits, %0d misses while the line is in its buffer",
             events_since(EV_READ_HIT_SRAM), events_since(EV_READ_HIT_MRAM),
             events_since(EV_DEMAND_MISS));
    expect_that(!dut.u_pipe.u_migrate.mig_if.idle,
                "migrate_demote_read: the demotion ended before the reads");
    // the demoted line's read counts as a hit in SRAM, the region it left
    expect_that(events_since(EV_READ_HIT_SRAM) == SRAM_WAYS && events_since(EV_READ_HIT_MRAM) == 0
                && events_since(EV_DEMAND_MISS) == 0,
                "migrate_demote_read: the demoted line was not served from its buffer as an SRAM hit");
    foreach (live[i])
      expect_that(state_of(3, live[i]) == ST_E,
                  $sformatf("migrate_demote_read: core 3 did not get %h in E", live[i]));

    // each read trains the signature of the line's fill as a read hit in SRAM, the demoted one too
    tick(50);
    foreach (live[i]) expected_sigs[int'(first_sig[live[i]])]++;
    for (int i = reads_from; i < place_log.size(); i++) begin
      int signature;
      if (place_log[i].eviction || place_log[i].is_write) continue;
      signature = int'(place_log[i].sig_index);
      read_events++;
      expect_that(place_log[i].reuse == REUSE_SHORT, $sformatf(
                  "migrate_demote_read: read event of signature %0d trains with reuse %0d, not as an SRAM hit",
                  signature,
                  place_log[i].reuse
                  ));
      if (expected_sigs.exists(signature) && expected_sigs[signature] > 0)
        expected_sigs[signature]--;
      else
        expect_that(0, $sformatf(
                    "migrate_demote_read: read event for signature %0d, which no live line holds",
                    signature
                    ));
    end
    $display("migrate_demote_read: %0d read training events for %0d reads", read_events,
             live.size());
    expect_that(read_events == live.size(), $sformatf(
                "migrate_demote_read: %0d read training events for %0d reads, the buffer read trains nothing",
                read_events,
                live.size()
                ));
    give_up_armed = 0;
    cfg.wq_threshold = 5'd12;
    wait_migrate_idle();
    expect_that(events_since(EV_MIGRATION) == 1, "migrate_demote_read: the demotion did not commit");
    foreach (live[i]) do_op(2, OP_LOAD, live[i]);
    evict_all();
    live.push_back(newcomer);
    read_back(live);
  endtask

  // SNOOPS AROUND A SWAP (review case L2)
  // Requests for the partner that need SnpShared or SnpInvalid, and back-invalidations from
  // filter pressure on the set, meet a swap in flight. The requests wait, the filter skips the
  // lines in migration, and every core sees the latest data.
  task automatic test_migrate_snoop();
    /*verilator no_inline_task*/
    int unsigned set = 4;
    line_t hot;
    line_t cold[$];
    line_t pressure[$];
    line_t every[$];
    send_percent = 100;
    // core 0 may only use SRAM way 0, so the partner of its swap is known
    cfg.sram_way_mask[0] = 4'b0001;
    for (int round = 0; round < 3; round++) begin
      hot = make_line(set, 2500 + round);
      every.push_back(hot);
      // the partner sits in SRAM way 0 with no holder
      cold.delete();
      cold.push_back(make_line(set, 2510 + round));
      cfg.sram_way_mask[1] = 4'b0001;
      do_op(1, OP_STORE, cold[0]);
      do_op(1, OP_EVICT, cold[0]);
      cfg.sram_way_mask[1] = '1;
      write_round(0, hot);
      write_round(0, hot);
      do_op(0, OP_LOAD, hot);
      do_op(0, OP_STORE, hot);
      push_kind(0, OP_EVICT, hot);
      wait_migrate_busy("migrate_snoop");
      case (round)
        // the partner is read from the buffer, written, then read by another core
        0: begin
          push_kind(1, OP_LOAD, cold[0]);
          push_kind(1, OP_STORE, cold[0]);
          push_kind(2, OP_LOAD, cold[0]);
        end
        // another core reads the partner for ownership while two hold it
        1: begin
          push_kind(1, OP_LOAD, cold[0]);
          push_kind(2, OP_LOAD, cold[0]);
          push_kind(3, OP_STORE, cold[0]);
        end
        // lines of the same filter set push entries out while the partner is listed
        default: begin
          push_kind(1, OP_LOAD, cold[0]);
          for (int i = 0; i < 12; i++) begin
            line_t line = make_line(set + 4 * (i % 3), 2600 + i);
            pressure.push_back(line);
            push_kind(2 + i % 2, OP_LOAD, line);
          end
          push_kind(3, OP_STORE, cold[0]);
        end
      endcase
      wait_all();
      wait_migrate_idle();
      $display("migrate_snoop: round %0d, %0d swaps, %0d migrations, %0d back-invalidations", round,
               swap_requests, event_count[15-EV_MIGRATION], event_count[7]);
      every.push_back(cold[0]);
      evict_all();
    end
    cfg.sram_way_mask[0] = '1;
    expect_that(swap_requests == 3, $sformatf(
                "migrate_snoop: %0d swaps started, expected 3", swap_requests));
    foreach (pressure[i]) every.push_back(pressure[i]);
    read_back(every);
  endtask

  // VERIFY FAILURE UNDER A FORWARDED READ
  // A write of the line fails verify twice and is retried while a read of the line is
  // forwarded from the queue, once for a line not in migration and once for the write that
  // starts its swap, whose read step then forwards the retried write.
  task automatic test_migrate_verify();
    /*verilator no_inline_task*/
    for (int round = 0; round < 2; round++) begin
      int unsigned set = 2 + 4 * round;
      line_t x = make_line(set, 2700 + round);
      line_t cold[$];
      int unsigned swaps_before = swap_requests;
      send_percent = 100;
      fill_sram(1, set, 2710 + 8 * round, cold);
      if (round == 1) begin
        write_round(0, x);
        write_round(0, x);
      end
      do_op(0, OP_LOAD, x);
      do_op(0, OP_STORE, x);
      tick(60);
      bt_mram_inject_pkg::fail_next_writes(mram_macro(set), 2);
      // the read follows the write-back's answer, while the write is still being retried
      do_op(0, OP_EVICT, x);
      push_kind(1, OP_LOAD, x);
      wait_all();
      wait_failures_used(set, "migrate_verify");
      wait_migrate_idle();
      $display("migrate_verify: round %0d, %0d write verify failures, %0d swaps", round,
               bt_mram_inject_pkg::write_fails[mram_macro(set)], swap_requests - swaps_before);
      expect_that(bt_mram_inject_pkg::write_fails[mram_macro(set)] >= 2 * (round + 1),
                  "migrate_verify: fewer verify failures than injected");
      expect_that(swap_requests == swaps_before + round, $sformatf(
                  "migrate_verify: round %0d started %0d swaps", round, swap_requests - swaps_before
                  ));
      evict_all();
      cold.push_back(x);
      read_back(cold);
      evict_all();
    end
  endtask

  // RETIREMENT DURING A SWAP (review case R3)
  // From the write hit that starts the swap on, every write of the sub-array fails verify,
  // while the core rewrites the line. The way retires, and clean-invalidates of the line and
  // its partners then find the newest data in memory.
  task automatic test_migrate_retire();
    /*verilator no_inline_task*/
    int unsigned set = 6;
    line_t hot = make_line(set, 2800);
    line_t cold[$];
    send_percent = 100;
    fill_sram(1, set, 2810, cold);
    write_round(0, hot);
    write_round(0, hot);
    do_op(0, OP_LOAD, hot);
    do_op(0, OP_STORE, hot);
    tick(60);
    bt_mram_inject_pkg::fail_next_writes(mram_macro(set), 1000);
    push_kind(0, OP_EVICT, hot);
    push_kind(0, OP_LOAD, hot);
    push_kind(0, OP_STORE, hot);
    push_kind(0, OP_EVICT, hot);
    wait_all();
    begin
      longint unsigned start = cycle;
      while (retirements == 0 && cycle - start < 5000) tick();
    end
    bt_mram_inject_pkg::fail_next_writes(mram_macro(set), 0);
    wait_all();
    wait_migrate_idle();
    $display("migrate_retire: %0d swaps, %0d retirements, %0d migrations", swap_requests,
             retirements, event_count[15-EV_MIGRATION]);
    expect_that(swap_requests == 1, "migrate_retire: the third write hit started no swap");
    expect_that(retirements != 0, "migrate_retire: no way retired");
    cold.push_back(hot);
    foreach (cold[i]) push_kind(1, OP_CLEAN_INVALID, cold[i]);
    wait_all();
    foreach (cold[i])
      expect_that(memory_line(cold[i]) === golden_line(cold[i]),
                  $sformatf("migrate_retire: memory does not hold the newest data of %h", cold[i]));
    read_back(cold);
  endtask

  // SET/WAY CLEAN AGAINST A SWAP (review case L5)
  // Clean steps for every way of the set are offered while a swap into the set is in flight.
  // None is accepted before the migration ends, and afterwards memory holds the latest data
  // of every dirty line of the set.
  task automatic test_migrate_setway();
    /*verilator no_inline_task*/
    int unsigned set = 10;
    line_t hot = make_line(set, 2900);
    line_t lines[$];
    longint unsigned accepted;
    longint unsigned first_accepted = 0;
    send_percent = 100;
    fill_sram(1, set, 2910, lines);
    write_round(0, hot);
    write_round(0, hot);
    do_op(0, OP_LOAD, hot);
    do_op(0, OP_STORE, hot);
    push_kind(0, OP_EVICT, hot);
    wait_migrate_busy("migrate_setway");
    for (int way = 0; way < NUM_WAYS; way++) begin
      run_step(MAINT_CLEAN_SET_WAY, set, way, accepted);
      if (way == 0) first_accepted = accepted;
    end
    wait_all();
    wait_steps_idle();
    $display("migrate_setway: first step accepted at %0d, engine idle at %0d", first_accepted,
             migrate_idle_cycle);
    expect_that(event_count[15-EV_MIGRATION] == 1, "migrate_setway: the swap did not commit");
    expect_that(first_accepted > migrate_idle_cycle && dut.u_pipe.u_migrate.mig_if.idle,
                "migrate_setway: a step of the set was accepted during the swap");
    lines.push_back(hot);
    foreach (lines[i])
      expect_that(memory_line(lines[i]) === golden_line(lines[i]), $sformatf(
                  "migrate_setway: memory copy of %h is stale after the clean", lines[i]));
    read_back(lines);
  endtask

  // PAIR DRAIN AGAINST A SWAP
  // A swap whose partner is in pair 0 keeps the pair busy, so the drain steps of the set wait.
  task automatic pair_drain_during_swap();
    /*verilator no_inline_task*/
    int unsigned set = 6;
    line_t hot = make_line(set, 1820);
    line_t cold[$];
    longint unsigned accepted;
    longint unsigned first_accepted = 0;
    cfg.sram_way_mask[0] = 4'b0011;
    cfg.sram_way_mask[1] = 4'b0011;
    fill_sram(1, set, 1830, cold);
    write_round(0, hot);
    write_round(0, hot);
    do_op(0, OP_LOAD, hot);
    do_op(0, OP_STORE, hot);
    push_kind(0, OP_EVICT, hot);
    wait_migrate_busy("pwr_pairs");
    expect_that(pwr_if.pair_busy[0], "pwr_pairs: pair 0 is not busy while a swap names it");
    pwr_if.pair_off_req = 2'b01;
    accepted = cycle;
    while (pwr_if.pair_busy[0]) begin
      if (cycle - accepted > 20000) fail("pwr_pairs: pair 0 stayed busy");
      tick();
    end
    for (int way = 0; way < 2; way++) begin
      run_step(MAINT_CLEAN_INV_SET_WAY, set, way, accepted);
      if (way == 0) first_accepted = accepted;
    end
    wait_all();
    wait_steps_idle();
    $display("pwr_pairs: drain step accepted at %0d, engine idle at %0d, %0d migrations",
             first_accepted, migrate_idle_cycle, event_count[15-EV_MIGRATION]);
    expect_that(first_accepted > migrate_idle_cycle && dut.u_pipe.u_migrate.mig_if.idle,
                "pwr_pairs: a drain step of the set was accepted during the swap");
    pwr_if.pair_off_req  = '0;
    cfg.sram_way_mask[0] = '1;
    cfg.sram_way_mask[1] = '1;
    tick(2);
    cold.push_back(hot);
    read_back(cold);
  endtask

  // FILL AGAINST A SWAP WITH AN EMPTY PARTNER
  // The partner of the swap is SRAM way 0, which is empty, and the other SRAM ways hold lines,
  // so way 0 is the only way of the region a fill could take without an eviction. A store miss
  // of another core in the set while the swap is in flight must fill elsewhere, and the swap
  // must commit.
  task automatic test_migrate_fill_busy();
    /*verilator no_inline_task*/
    for (int round = 0; round < 2; round++) begin
      int unsigned set = 7 + 4 * round;
      line_t hot = make_line(set, 3000 + round);
      line_t newcomer = make_line(set, 3010 + round);
      line_t lines[$];
      longint unsigned start;
      send_percent = 100;
      cfg.sram_way_mask[0] = 4'b0001;
      cfg.sram_way_mask[1] = 4'b1110;
      for (int i = 0; i < SRAM_WAYS - 1; i++) begin
        lines.push_back(make_line(set, 3020 + 8 * round + i));
        do_op(1, OP_STORE, lines[i]);
        do_op(1, OP_EVICT, lines[i]);
      end
      cfg.sram_way_mask[1] = '1;
      mark_events();
      write_round(0, hot);
      write_round(0, hot);
      do_op(0, OP_LOAD, hot);
      do_op(0, OP_STORE, hot);
      push_kind(0, OP_EVICT, hot);
      wait_migrate_busy("migrate_fill_busy");
      expect_that(!last_swap_cold_valid && last_swap_sram_way == 0, $sformatf(
                  "migrate_fill_busy: round %0d, the swap partner is not the empty SRAM way 0",
                  round));
      watch_line = newcomer;
      watch_in_swap = 0;
      start = cycle;
      push_kind(2 + round, OP_STORE, newcomer);
      wait_all();
      $display("migrate_fill_busy: round %0d, store miss answered after %0d cycles, engine idle at %0d",
               round, cycle - start, migrate_idle_cycle);
      expect_that(watch_in_swap, $sformatf(
                  "migrate_fill_busy: round %0d, the store miss was decided after the swap", round));
      wait_migrate_idle();
      expect_that(events_since(EV_MIGRATION) == 1, $sformatf(
                  "migrate_fill_busy: round %0d, %0d migrations, expected the swap to commit",
                  round, events_since(EV_MIGRATION)));
      mark_events();
      do_op(1, OP_LOAD, hot);
      expect_that(events_since(EV_READ_HIT_SRAM) == 1, $sformatf(
                  "migrate_fill_busy: round %0d, %h is not in SRAM after its swap", round, hot));
      cfg.sram_way_mask[0] = '1;
      evict_all();
      lines.push_back(hot);
      lines.push_back(newcomer);
      read_back(lines);
      evict_all();
    end
    expect_that(swap_requests == 2, $sformatf(
                "migrate_fill_busy: %0d swaps taken, expected 2", swap_requests));
  endtask

  // BACK-INVALIDATION AIMED AT A SWAP PARTNER (review case L2)
  // The partner C of a swap is shared by cores 1 and 2, and the swap is held before its commit
  // by a write-queue threshold of 0. Seven load misses of other lines of C's filter set, with a
  // slow memory, take and hold the seven other entries of the filter set, so C's entry is the
  // only one that victim choice could take. An eighth load miss of the filter set must then
  // wait, and must not back-invalidate C while the swap is in flight.
  task automatic test_migrate_backinv();
    /*verilator no_inline_task*/
    int unsigned set = 1;
    line_t hot = make_line(set, 3100);
    line_t partner = make_line(set, 3101);
    line_t misses[$];
    line_t last_miss = make_line(set + 8, 3120);
    line_t every[$];
    longint unsigned start;
    send_percent = 100;
    cfg.sram_way_mask[0] = 4'b0001;
    cfg.sram_way_mask[1] = 4'b0001;
    do_op(1, OP_STORE, partner);
    do_op(1, OP_EVICT, partner);
    cfg.sram_way_mask[1] = '1;
    do_op(1, OP_LOAD, partner);
    do_op(2, OP_LOAD, partner);
    expect_that(state_of(1, partner) == ST_S && state_of(2, partner) == ST_S,
                "migrate_backinv: the partner is not shared by cores 1 and 2");

    write_round(0, hot);
    write_round(0, hot);
    do_op(0, OP_LOAD, hot);
    do_op(0, OP_STORE, hot);
    watch_line = partner;
    watch_snoops = 0;
    backinv_in_swap = 0;
    swap_threshold_armed = 1;
    push_kind(0, OP_EVICT, hot);
    wait_migrate_busy("migrate_backinv");
    wait_all();
    expect_that(last_swap_cold_valid && last_swap_sram_way == 0, 
                "migrate_backinv: the swap partner is not the line in SRAM way 0");
    tick(80);
    expect_that(!dut.u_pipe.u_migrate.mig_if.idle,
                "migrate_backinv: the swap ended before the misses");

    tb_bank_pkg::fill_latency_min = 250;
    tb_bank_pkg::fill_latency_max = 300;
    for (int i = 0; i < SF_WAYS - 1; i++) begin
      misses.push_back(make_line(set + 4 * (i % 4), 3110 + i));
      push_kind(i % NUM_CORES, OP_LOAD, misses[i]);
    end
    tick(40);
    start = cycle;
    push_kind(3, OP_LOAD, last_miss);
    tick(150);
    expect_that(!dut.u_pipe.u_migrate.mig_if.idle,
                "migrate_backinv: the swap ended before the eighth miss was decided");
    expect_that(outstanding.size() == SF_WAYS, $sformatf(
                "migrate_backinv: %0d requests outstanding, expected the eight misses",
                outstanding.size()));
    $display("migrate_backinv: %0d back-invalidations and %0d snoops of the partner during the swap",
             backinv_in_swap, watch_snoops);
    expect_that(watch_snoops == 0 && backinv_in_swap == 0,
                "migrate_backinv: a back-invalidation started during the swap");

    cfg.wq_threshold = 5'd12;
    wait_all();
    $display("migrate_backinv: eighth miss answered %0d cycles after it was sent, engine idle at %0d",
             cycle - start, migrate_idle_cycle);
    wait_migrate_idle();
    expect_that(event_count[15-EV_MIGRATION] == 1, "migrate_backinv: the swap did not commit");
    expect_that(watch_snoops == 0, "migrate_backinv: the partner was snooped during the swap");
    tb_bank_pkg::fill_latency_min = 20;
    tb_bank_pkg::fill_latency_max = 60;
    cfg.sram_way_mask[0] = '1;
    every = misses;
    every.push_back(hot);
    every.push_back(partner);
    every.push_back(last_miss);
    evict_all();
    read_back(every);
  endtask
