// Races between an older copy of a line and a pass that changes the line, included inside tb_bank.

  // HELPERS
  function automatic int unsigned snoop_count(input int core, input line_t line);
    key_t k = key(core, line);
    return snoops_to.exists(k) ? snoops_to[k] : 0;
  endfunction

  // The way of an MRAM line from its tag row, or -1.
  task automatic mram_way_of(input line_t line, input int unsigned set, output int way);
    /*verilator no_inline_task*/
    tag_row_t row;
    read_tag_row(set, row);
    way = -1;
    for (int w = 0; w < MRAM_WAYS; w++)
      if (row.line_valid[w] && row.tag[w] == tag_of(line)) way = SRAM_WAYS + w;
  endtask

  task automatic still_in_way(input line_t line, input int unsigned set, input int way,
                              input string what);
    /*verilator no_inline_task*/
    int now_way;
    mram_way_of(line, set, now_way);
    expect_that(now_way == way, $sformatf("%s: line %h left way %0d (now %0d)", what, line, way,
                                          now_way));
  endtask

  // The macro is held busy only with the write queue empty, because a queued write would
  // then break the controller's bound on the time a write waits.
  task automatic hold_macro(input int unsigned set);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    while (dut.mram_if.occupancy != 0) begin
      if (cycle - start > 5000) fail("copies: the MRAM write queue never emptied");
      tick();
    end
    tick(20);
    bt_mram_inject_pkg::force_busy(mram_macro(set), 100_000);
  endtask

  // The scrub reads the line with a corrected error while the macro is held busy, so the read
  // waits in the controller and the scrub MSHR keeps its copy until the macro is let go.
  task automatic hold_scrub(input line_t line, input int unsigned set, input string what);
    /*verilator no_inline_task*/
    longint unsigned start;
    flip_set_rows(set, random_flips(1));
    hold_macro(set);
    scrub_on();
    start = cycle;
    while (!scrub_holds(line)) begin
      if (cycle - start > 20000) fail($sformatf("%s: the scrub never read %h", what, line));
      tick();
    end
    cfg.scrub_en = 1'b0;
    tick(40);
  endtask

  task automatic release_macro(input int unsigned set);
    /*verilator no_inline_task*/
    bt_mram_inject_pkg::busy_cycles[mram_macro(set)] = 0;
  endtask

  function automatic bit atomic_fetching(input line_t line);
    /*verilator no_inline_task*/
    for (int m = 0; m < MSHRS; m++)
      if (dut.mshr[m].valid && dut.mshr[m].opcode == REQ_ATOMIC && dut.mshr[m].line == line
          && dut.mshr[m].phase == bt_bank_pkg::MSHR_FETCH)
        return 1;
    return 0;
  endfunction

  function automatic bit mshr_fetching(input line_t line);
    /*verilator no_inline_task*/
    for (int m = 0; m < MSHRS; m++)
      if (dut.mshr[m].valid && dut.mshr[m].line == line && dut.mshr[m].phase == bt_bank_pkg::MSHR_FETCH)
        return 1;
    return 0;
  endfunction

  function automatic bit evicting(input line_t line);
    /*verilator no_inline_task*/
    for (int e = 0; e < EVICT_ENTRIES; e++)
      if (dut.evict_valid[e] && dut.evict_line[e] == line) return 1;
    return 0;
  endfunction

  task automatic wait_until_atomic_fetching(input line_t line, input string what);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    while (!atomic_fetching(line)) begin
      if (cycle - start > 5000) fail($sformatf("%s: the atomic never read the L2 copy of %h", what,
                                               line));
      tick();
    end
  endtask

  // OPERATIONS IN THE BACKGROUND
  // A maintenance operation or a power step is started in its own thread, and the test reads
  // the cycle of its end, or 0 while it runs.
  longint unsigned maint_done_cycle;
  bit maint_memory_clean;  // memory held the golden line at op_done
  longint unsigned step_accept_cycle;

  task automatic start_maint(input maint_op_e op, input int unsigned set, input int unsigned way,
                             input line_t line);
    /*verilator no_inline_task*/
    maint_done_cycle = 0;
    maint_memory_clean = 0;
    fork
      begin
        automatic maint_op_e maint_op = op;
        automatic int unsigned maint_set = set;
        automatic int unsigned maint_way = way;
        automatic line_t maint_line = line;
        longint unsigned accepted;
        longint unsigned done;
        run_maint(maint_op, maint_set, maint_way, maint_line, accepted, done);
        maint_memory_clean = memory_line(maint_line) === golden_line(maint_line);
        maint_done_cycle = done;
      end
    join_none
    tick();
  endtask

  task automatic start_step(input maint_op_e op, input int unsigned set, input int unsigned way);
    /*verilator no_inline_task*/
    step_accept_cycle = 0;
    fork
      begin
        automatic maint_op_e step_op = op;
        automatic int unsigned step_set = set;
        automatic int unsigned step_way = way;
        longint unsigned accepted;
        run_step(step_op, step_set, step_way, accepted);
        step_accept_cycle = accepted;
      end
    join_none
    tick();
  endtask

  task automatic wait_background(input string what);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    while (maint_done_cycle == 0) begin
      if (cycle - start > 20000) fail($sformatf("%s: the maintenance operation never ended", what));
      tick();
    end
  endtask

  task automatic wait_step_accepted(input string what);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    while (step_accept_cycle == 0) begin
      if (cycle - start > 20000) fail($sformatf("%s: the power step was never accepted", what));
      tick();
    end
  endtask

  // SCRUB READ AGAINST A REQUEST'S SNOOP
  // Core 0 holds X in M while a scrub holds the L2 copy. A read of X by core 1 must wait for
  // the scrub, so no snoop of X goes out until the scrub has written its copy. The read then
  // snoops core 0 and returns core 0's data.
  task automatic test_copies_scrub_snoop();
    /*verilator no_inline_task*/
    localparam string Name = "copies_scrub_snoop";
    int unsigned set = 1;
    line_t x = make_line(set, 5101);
    int unsigned snoops_before;
    send_percent = 100;
    msg_ready_percent = 100;

    mram_line(x, set, 0);
    do_op(0, OP_LOAD, x);
    do_op(0, OP_STORE, x);
    expect_that(state_of(0, x) == ST_M, $sformatf("%s: core 0 does not hold %h in M", Name, x));

    hold_scrub(x, set, Name);
    snoops_before = snoop_count(0, x);
    push_kind(1, OP_LOAD, x);
    tick(400);
    expect_that(snoop_count(0, x) == snoops_before, $sformatf(
                "%s: core 0 was snooped for %h while the scrub held the line", Name, x));
    expect_that(!core_idle(1), $sformatf("%s: the read of %h ended while the scrub held it", Name,
                                         x));
    expect_that(scrub_holds(x), $sformatf("%s: the scrub of %h ended under a busy macro", Name, x));

    release_macro(set);
    wait_scrub_free(x);
    wait_report(ERR_CORRECTED, ERR_STORE_MRAM_DATA, x, "scrub read");
    wait_core(1);
    expect_that(snoop_count(0, x) == snoops_before + 1, $sformatf(
                "%s: the read of %h sent %0d snoops to core 0", Name, x,
                snoop_count(0, x) - snoops_before));
    expect_that(state_of(0, x) == ST_S && state_of(1, x) == ST_S, $sformatf(
                "%s: cores 0 and 1 do not share %h", Name, x));

    do_op(2, OP_CLEAN_SHARED, x);
    evict_all();
    read_back('{x});
  endtask

  // SCRUB READ AGAINST STEPS AND MAINTENANCE
  // While a scrub holds dirty line X, a power step on X's way, a set/way clean of the
  // maintenance port and a clean by address are each refused until the scrub has written
  // its copy. Each then writes the line's latest data to memory.
  task automatic test_copies_scrub_step();
    /*verilator no_inline_task*/
    localparam string Name = "copies_scrub_step";
    int unsigned set = 5;
    line_t x = make_line(set, 5201);
    int way;
    longint unsigned freed;
    send_percent = 100;

    mram_line(x, set, 1);
    mram_way_of(x, set, way);
    expect_that(way >= SRAM_WAYS, $sformatf("%s: %h is not in MRAM", Name, x));

    for (int round = 0; round < 3; round++) begin
      string what = $sformatf("%s round %0d", Name, round);
      if (round == 2) begin
        do_op(0, OP_LOAD, x);
        do_op(0, OP_STORE, x);
        do_op(0, OP_EVICT, x);
        still_in_way(x, set, way, what);
        tick(200);
      end
      hold_scrub(x, set, what);
      case (round)
        0: start_step(MAINT_CLEAN_SET_WAY, set, way);
        1: start_maint(MAINT_CLEAN_SET_WAY, set, way, '0);
        default: start_maint(MAINT_CLEAN_ADDR, 0, 0, x);
      endcase
      tick(400);
      expect_that(scrub_holds(x), $sformatf("%s: the scrub of %h ended under a busy macro", what,
                                            x));
      if (round == 0)
        expect_that(step_accept_cycle == 0, $sformatf("%s: the step was taken while the scrub held %h",
                                                      what, x));
      else
        expect_that(maint_done_cycle == 0, $sformatf(
                    "%s: the operation ended while the scrub held %h", what, x));

      release_macro(set);
      wait_scrub_free(x);
      freed = cycle;
      if (round == 0) begin
        wait_step_accepted(what);
        wait_steps_idle();
        expect_that(step_accept_cycle >= freed - 4, $sformatf(
                    "%s: step accepted at %0d, scrub freed at %0d", what, step_accept_cycle, freed));
      end else begin
        wait_background(what);
        expect_that(maint_done_cycle >= freed - 4, $sformatf(
                    "%s: operation ended at %0d, scrub freed at %0d", what, maint_done_cycle, freed));
      end
      tick(200);
      expect_that(memory_line(x) === golden_line(x), $sformatf(
                  "%s: memory does not hold the latest data of %h", what, x));
      still_in_way(x, set, way, what);
    end
    read_back('{x});
  endtask

  // SCRUB READ AGAINST A FILL
  // Core 1 may only use X's MRAM way while a scrub holds X there. Its miss in the set must not
  // take the way, so X stays in place until the scrub ends.
  task automatic test_copies_scrub_fill();
    /*verilator no_inline_task*/
    localparam string Name = "copies_scrub_fill";
    int unsigned set = 2;
    line_t x = make_line(set, 5301);
    line_t y = make_line(set, 5302);
    int way;
    send_percent = 100;

    mram_line(x, set, 1);
    mram_way_of(x, set, way);
    expect_that(way >= SRAM_WAYS, $sformatf("%s: %h is not in MRAM", Name, x));

    hold_scrub(x, set, Name);
    cfg.sram_way_mask[1] = '0;
    cfg.mram_way_mask[1] = MRAM_WAYS'(1) << (way - SRAM_WAYS);
    push_kind(1, OP_LOAD, y);
    tick(400);
    expect_that(scrub_holds(x), $sformatf("%s: the scrub of %h ended under a busy macro", Name, x));
    still_in_way(x, set, way, Name);

    release_macro(set);
    wait_scrub_free(x);
    wait_all();
    cfg.sram_way_mask[1] = '1;
    cfg.mram_way_mask[1] = '1;
    tick(200);
    evict_all();
    read_back('{x, y});
    do_op(2, OP_CLEAN_SHARED, x);
  endtask

  // ATOMIC READ OF THE L2 COPY AGAINST A STORE
  // The atomic of core 2 reads X from MRAM while the macro is held busy. A store of core 1 must
  // wait behind the atomic's MSHR, so it sees the atomic's result.
  task automatic test_copies_atomic_store();
    /*verilator no_inline_task*/
    localparam string Name = "copies_atomic_store";
    int unsigned set = 3;
    line_t x = make_line(set, 5401);
    op_t atomic;
    send_percent = 100;
    msg_ready_percent = 100;

    mram_line(x, set, 0);
    hold_macro(set);
    atomic = new_op(OP_ATOMIC, x);
    atomic.offset = 8;
    push(2, atomic);
    wait_until_atomic_fetching(x, Name);

    // the testbench locks the line for the atomic, and the store is let through on purpose
    lock_core.delete(x);
    push_kind(1, OP_STORE, x);
    tick(400);
    expect_that(!core_idle(1) && !core_idle(2), $sformatf(
                "%s: a request of %h ended while the atomic read the L2 copy", Name, x));
    expect_that(state_of(1, x) == ST_I, $sformatf("%s: core 1 took %h during the atomic", Name, x));

    release_macro(set);
    wait_all();
    expect_that(state_of(1, x) == ST_M, $sformatf("%s: core 1 does not hold %h in M", Name, x));

    // a second atomic takes the stored line from core 1
    atomic = new_op(OP_ATOMIC, x);
    atomic.offset = 16;
    atomic.size64 = 0;
    push(3, atomic);
    wait_all();
    do_op(0, OP_CLEAN_SHARED, x);
    evict_all();
    read_back('{x});
  endtask

  // ATOMIC READ OF THE L2 COPY AGAINST SNOOP ANSWERS
  // Round 0: cores 0 and 1 share X, are both snooped and answer clean, and only then is the
  // L2 copy read. A read by core 0 during that read waits, so no new holder appears.
  // Round 1: core 0 holds X in M, and the atomic works on core 0's answer.
  task automatic test_copies_atomic_snoop();
    /*verilator no_inline_task*/
    localparam string Name = "copies_atomic_snoop";
    int unsigned set = 7;
    line_t x = make_line(set, 5501);
    line_t z = make_line(set, 5502);
    int unsigned snoops_before[2];
    send_percent = 100;
    msg_ready_percent = 100;

    mram_line(x, set, 0);
    do_op(0, OP_LOAD, x);
    do_op(1, OP_LOAD, x);
    expect_that(state_of(0, x) == ST_S && state_of(1, x) == ST_S, $sformatf(
                "%s: cores 0 and 1 do not share %h", Name, x));
    foreach (snoops_before[core]) snoops_before[core] = snoop_count(core, x);
    hold_macro(set);
    push_kind(2, OP_ATOMIC, x);
    wait_until_atomic_fetching(x, Name);
    foreach (snoops_before[core])
      expect_that(snoop_count(core, x) == snoops_before[core] + 1 && state_of(core, x) == ST_I,
                  $sformatf("%s: core %0d was not snooped out of %h before the L2 read", Name,
                            core, x));

    lock_core.delete(x);
    push_kind(0, OP_LOAD, x);
    tick(400);
    expect_that(!core_idle(0) && state_of(0, x) == ST_I, $sformatf(
                "%s: core 0 read %h while the atomic read the L2 copy", Name, x));
    release_macro(set);
    wait_all();
    expect_that(state_of(0, x) != ST_I, $sformatf("%s: core 0 did not get %h", Name, x));

    // the answer carries the data, so the atomic reads no L2 copy
    mram_line(z, set, 0);
    do_op(0, OP_LOAD, z);
    do_op(0, OP_STORE, z);
    expect_that(state_of(0, z) == ST_M, $sformatf("%s: core 0 does not hold %h in M", Name, z));
    do_op(3, OP_ATOMIC, z);
    expect_that(state_of(0, z) == ST_I, $sformatf("%s: core 0 still holds %h", Name, z));

    do_op(1, OP_CLEAN_SHARED, x);
    do_op(1, OP_CLEAN_SHARED, z);
    evict_all();
    read_back('{x, z});
  endtask

  // ATOMIC READ OF THE L2 COPY AGAINST MAINTENANCE
  // While the atomic's MRAM read waits, a clean-invalidate by address (round 0) and a power
  // step on the line's way (round 1) are refused. Both end after the atomic, and memory then
  // holds the atomic's result.
  task automatic test_copies_atomic_maint();
    /*verilator no_inline_task*/
    localparam string Name = "copies_atomic_maint";
    int unsigned set = 6;
    send_percent = 100;
    msg_ready_percent = 100;

    for (int round = 0; round < 2; round++) begin
      string what = $sformatf("%s round %0d", Name, round);
      line_t x = make_line(set, 5601 + round);
      int way;
      mram_line(x, set, 1);
      mram_way_of(x, set, way);
      expect_that(way >= SRAM_WAYS, $sformatf("%s: %h is not in MRAM", what, x));

      hold_macro(set);
      push_kind(2, OP_ATOMIC, x);
      wait_until_atomic_fetching(x, what);
      if (round == 0) start_maint(MAINT_CLEAN_INV_ADDR, 0, 0, x);
      else start_step(MAINT_CLEAN_SET_WAY, set, way);
      tick(400);
      expect_that(!core_idle(2), $sformatf("%s: the atomic of %h ended under a busy macro", what,
                                           x));
      if (round == 0)
        expect_that(maint_done_cycle == 0, $sformatf(
                    "%s: the clean-invalidate ended while the atomic held %h", what, x));
      else
        expect_that(step_accept_cycle == 0, $sformatf(
                    "%s: the step was taken while the atomic held %h", what, x));

      release_macro(set);
      wait_all();
      if (round == 0) begin
        wait_background(what);
        expect_that(maint_memory_clean, $sformatf(
                    "%s: memory did not hold the atomic's result of %h at op_done", what, x));
      end else begin
        wait_step_accepted(what);
        wait_steps_idle();
        tick(200);
        expect_that(memory_line(x) === golden_line(x), $sformatf(
                    "%s: memory does not hold the atomic's result of %h", what, x));
      end
      read_back('{x});
      evict_all();
    end
  endtask

  // MSHR LINE BUFFER AGAINST ITS OWN SNOOP'S ANSWER
  // Core 0 holds X in M, and core 1 stores to X. The dirty answer loads the MSHR's buffer and,
  // when the L2 holds X, its way in the same pass. X sits in SRAM (round 0), in MRAM (round 1)
  // and nowhere in the L2 (round 2).
  task automatic test_copies_mshr_snoop();
    /*verilator no_inline_task*/
    localparam string Name = "copies_mshr_snoop";
    int unsigned set = 4;
    line_t lines[$];
    send_percent = 100;

    for (int round = 0; round < 3; round++) begin
      string what = $sformatf("%s round %0d", Name, round);
      line_t x = make_line(set, 5701 + round);
      int unsigned snoops_before;
      lines.push_back(x);
      case (round)
        0: begin
          cfg.mram_way_mask[0] = '0;
          do_op(0, OP_STORE, x);
          cfg.mram_way_mask[0] = '1;
        end
        1: begin
          mram_line(x, set, 0);
          do_op(0, OP_LOAD, x);
          do_op(0, OP_STORE, x);
        end
        default: begin
          // one SRAM way for core 0, so its next miss in the set drops X from the L2
          line_t y = make_line(set, 5711);
          lines.push_back(y);
          cfg.sram_way_mask[0] = 4'b0001;
          cfg.mram_way_mask[0] = '0;
          do_op(0, OP_STORE, x);
          do_op(0, OP_LOAD, y);
          cfg.sram_way_mask[0] = '1;
          cfg.mram_way_mask[0] = '1;
        end
      endcase
      expect_that(state_of(0, x) == ST_M, $sformatf("%s: core 0 does not hold %h in M", what, x));
      snoops_before = snoop_count(0, x);
      do_op(1, OP_STORE, x);
      expect_that(snoop_count(0, x) == snoops_before + 1 && state_of(0, x) == ST_I, $sformatf(
                  "%s: core 0 was not snooped out of %h", what, x));
      do_op(2, OP_LOAD, x);
      do_op(3, OP_CLEAN_SHARED, x);
    end
    evict_all();
    read_back(lines);
  endtask

  // MSHR LINE BUFFER AGAINST MAINTENANCE
  // A miss of X waits 1500 cycles for its fill, and a clean-invalidate of X by address is
  // refused until the fill has been written and answered. It then takes X from core 1.
  task automatic test_copies_mshr_maint();
    /*verilator no_inline_task*/
    localparam string Name = "copies_mshr_maint";
    int unsigned set = 8;
    line_t x = make_line(set, 5801);
    longint unsigned start;
    send_percent = 100;

    tb_bank_pkg::fill_latency_min = 1500;
    tb_bank_pkg::fill_latency_max = 1500;
    push_kind(1, OP_STORE, x);
    start = cycle;
    while (!mshr_fetching(x)) begin
      if (cycle - start > 2000) fail($sformatf("%s: no memory read of %h", Name, x));
      tick();
    end
    tb_bank_pkg::fill_latency_min = 20;
    tb_bank_pkg::fill_latency_max = 60;
    start_maint(MAINT_CLEAN_INV_ADDR, 0, 0, x);
    tick(400);
    expect_that(maint_done_cycle == 0 && !core_idle(1), $sformatf(
                "%s: the clean-invalidate of %h ended before the fill", Name, x));

    wait_core(1);
    wait_background(Name);
    expect_that(maint_memory_clean, $sformatf(
                "%s: memory did not hold the latest data of %h at op_done", Name, x));
    expect_that(state_of(1, x) == ST_I, $sformatf("%s: core 1 still holds %h", Name, x));
    read_back('{x});
  endtask

  // EVICTION ENTRY AGAINST A CLEAN BY ADDRESS
  // Dirty X leaves the L2 while memory takes no write, so its only L2-side copy is the
  // eviction entry. A clean of X by address must not end before memory holds that data.
  task automatic test_copies_evict_maint();
    /*verilator no_inline_task*/
    localparam string Name = "copies_evict_maint";
    int unsigned set = 9;
    line_t x = make_line(set, 5901);
    line_t y = make_line(set, 5902);
    send_percent = 100;

    cfg.sram_way_mask[0] = 4'b0001;
    cfg.mram_way_mask[0] = '0;
    do_op(0, OP_STORE, x);
    do_op(0, OP_EVICT, x);
    tb_bank_pkg::wr_ready_percent = 0;
    do_op(0, OP_LOAD, y);
    cfg.sram_way_mask[0] = '1;
    cfg.mram_way_mask[0] = '1;
    expect_that(evicting(x), $sformatf("%s: %h has no eviction entry", Name, x));

    start_maint(MAINT_CLEAN_ADDR, 0, 0, x);
    tick(400);
    expect_that(maint_done_cycle == 0, $sformatf(
                "%s: the clean of %h ended while its write to memory was held", Name, x));
    tb_bank_pkg::wr_ready_percent = 80;
    wait_background(Name);
    expect_that(maint_memory_clean, $sformatf(
                "%s: memory did not hold the latest data of %h at op_done", Name, x));
    evict_all();
    read_back('{x, y});
  endtask

  // EVICTION ENTRY AGAINST A DIRTY BACK-INVALIDATION ANSWER
  // The L2 drops dirty X while core 0 holds a newer copy in M and memory takes no write, so the
  // older data waits in an eviction entry. A miss in X's full filter set then back-invalidates
  // X, and core 0's answer takes a second, newer eviction entry. Memory must end with the answer.
  task automatic test_copies_evict_backinv();
    /*verilator no_inline_task*/
    localparam string Name = "copies_evict_backinv";
    int unsigned set = 1;
    line_t x = make_line(set, 6001);
    line_t y = make_line(set, 6002);
    line_t z = make_line(set + 12, 6020);
    line_t spare = make_line(set + 1, 6030);
    line_t others[$];
    line_t every[$];
    int unsigned snoops_before;
    int entries;
    data_t answer;
    longint unsigned start;
    send_percent = 100;
    msg_ready_percent = 100;

    cfg.sram_way_mask[0] = 4'b0001;
    cfg.mram_way_mask[0] = '0;
    do_op(0, OP_STORE, x);
    do_op(0, OP_EVICT, x);
    do_op(0, OP_LOAD, x);
    do_op(0, OP_STORE, x);
    tb_bank_pkg::wr_ready_percent = 0;
    do_op(0, OP_LOAD, y);
    cfg.sram_way_mask[0] = '1;
    cfg.mram_way_mask[0] = '1;
    expect_that(evicting(x) && state_of(0, x) == ST_M, $sformatf(
                "%s: %h is not both in an eviction entry and in M in core 0", Name, x));

    for (int i = 0; i < SF_WAYS - 2; i++) begin
      others.push_back(make_line(set + 4 * (1 + i % 3), 6010 + i));
      do_op(1 + i % 3, OP_LOAD, others[i]);
    end
    do_op(3, OP_LOAD, spare);
    filter_line = x;
    filter_watch = 1;
    do_op(3, OP_LOAD, others[0]);
    tick(20);
    expect_that(filter_way >= 0 && filter_valid_count == SF_WAYS, $sformatf(
                "%s: the filter set of %h is not full (%0d entries, way %0d)", Name, x,
                filter_valid_count, filter_way));

    aim_filter_victim(3, spare, Name);
    snoops_before = snoop_count(0, x);
    push_kind(1, OP_LOAD, z);
    start = cycle;
    while (!(snoop_count(0, x) == snoops_before + 1 && answer_queue[0].size() == 0)) begin
      if (cycle - start > 2000) fail($sformatf("%s: no back-invalidation of %h", Name, x));
      tick();
    end
    answer = golden_line(x);
    tick(40);
    entries = 0;
    for (int e = 0; e < EVICT_ENTRIES; e++)
      if (dut.evict_valid[e] && dut.evict_line[e] == x) entries++;
    expect_that(entries == 2, $sformatf("%s: %0d eviction entries of %h, expected 2", Name,
                                        entries, x));

    tb_bank_pkg::wr_ready_percent = 80;
    wait_all();
    tick(600);
    filter_watch = 0;
    expect_that(memory_line(x) === answer, $sformatf(
                "%s: memory holds an older copy of %h, %s", Name, x,
                line_diff(answer, memory_line(x))));
    every = others;
    every.push_back(x);
    every.push_back(y);
    every.push_back(z);
    every.push_back(spare);
    evict_all();
    read_back(every);
  endtask

  // MSHR LINE BUFFER AGAINST A BACK-INVALIDATION
  // Core 1's read of X waits for core 0's answer, so its MSHR holds X's filter entry. A miss in
  // the full filter set, with the victim pointer on X's entry, must back-invalidate another line.
  task automatic test_copies_mshr_backinv();
    /*verilator no_inline_task*/
    localparam string Name = "copies_mshr_backinv";
    int unsigned set = 2;
    line_t x = make_line(set, 6101);
    line_t z = make_line(set + 12, 6120);
    line_t spare = make_line(set + 1, 6130);
    line_t others[$];
    line_t every[$];
    int unsigned snoops_before;
    int unsigned backinv_before;
    longint unsigned start;
    send_percent = 100;
    msg_ready_percent = 100;

    do_op(0, OP_STORE, x);
    for (int i = 0; i < SF_WAYS - 1; i++) begin
      others.push_back(make_line(set + 4 * (1 + i % 3), 6110 + i));
      do_op(1 + i % 3, OP_LOAD, others[i]);
    end
    do_op(3, OP_LOAD, spare);
    filter_line = x;
    filter_watch = 1;
    do_op(3, OP_LOAD, others[0]);
    tick(20);
    expect_that(filter_way >= 0 && filter_valid_count == SF_WAYS, $sformatf(
                "%s: the filter set of %h is not full (%0d entries, way %0d)", Name, x,
                filter_valid_count, filter_way));

    answer_hold[0] = 1'b1;
    snoops_before = snoop_count(0, x);
    push_kind(1, OP_LOAD, x);
    start = cycle;
    while (snoop_count(0, x) != snoops_before + 1) begin
      if (cycle - start > 2000) fail($sformatf("%s: core 0 was never snooped for %h", Name, x));
      tick();
    end
    aim_filter_victim(3, spare, Name);
    backinv_before = event_count[7];
    push_kind(2, OP_LOAD, z);
    tick(400);
    expect_that(event_count[7] > backinv_before, $sformatf(
                "%s: the miss of %h back-invalidated no line", Name, z));
    expect_that(snoop_count(0, x) == snoops_before + 1, $sformatf(
                "%s: X's entry was back-invalidated while an MSHR held it (%0d snoops)", Name,
                snoop_count(0, x) - snoops_before));
    expect_that(core_idle(2), $sformatf("%s: the miss of %h did not finish", Name, z));

    answer_hold[0] = 1'b0;
    wait_all();
    filter_watch = 0;
    expect_that(state_of(1, x) != ST_I, $sformatf("%s: core 1 did not get %h", Name, x));
    every = others;
    every.push_back(x);
    every.push_back(z);
    every.push_back(spare);
    evict_all();
    read_back(every);
  endtask

  // SCRUB READ AGAINST A DEMOTION
  // Four dirty reused lines fill the SRAM ways of the set, and a scrub holds X in MRAM. A store
  // of core 2, which may only use X's MRAM way, demotes an SRAM line. The demotion must not
  // take X's way while the scrub holds it, and commits after the scrub has ended.
  task automatic test_copies_scrub_demote();
    /*verilator no_inline_task*/
    localparam string Name = "copies_scrub_demote";
    int unsigned set = 10;
    line_t x = make_line(set, 6201);
    line_t newcomer = make_line(set, 6220);
    line_t live[$];
    int way;
    int unsigned demotions_before;
    int unsigned migrations_before;
    send_percent = 100;

    mram_line(x, set, 0);
    mram_way_of(x, set, way);
    expect_that(way >= SRAM_WAYS, $sformatf("%s: %h is not in MRAM", Name, x));
    fill_sram(1, set, 6210, live);

    hold_scrub(x, set, Name);
    cfg.mram_way_mask[2] = MRAM_WAYS'(1) << (way - SRAM_WAYS);
    demotions_before = demote_requests;
    migrations_before = event_count[15-EV_MIGRATION];
    do_op(2, OP_STORE, newcomer);
    tick(400);
    expect_that(demote_requests == demotions_before + 1, $sformatf(
                "%s: the store of %h asked for %0d demotions", Name, newcomer,
                demote_requests - demotions_before));
    expect_that(event_count[15-EV_MIGRATION] == migrations_before, $sformatf(
                "%s: a demotion committed while the scrub held %h", Name, x));
    expect_that(scrub_holds(x), $sformatf("%s: the scrub of %h ended under a busy macro", Name, x));
    still_in_way(x, set, way, Name);

    release_macro(set);
    wait_scrub_free(x);
    wait_migrate_idle();
    cfg.mram_way_mask[2] = '1;
    live.push_back(x);
    live.push_back(newcomer);
    evict_all();
    read_back(live);
  endtask

  // REFETCH ENTRY AGAINST A WRITE OF THE LINE TO MEMORY
  // A power step cleans dirty X while memory takes no write, so X is clean in the L2 and its
  // data waits in an eviction entry. A read of X then finds an uncorrectable error and starts a
  // refetch, whose memory read must wait until memory has taken the write.
  task automatic test_copies_refetch_write();
    /*verilator no_inline_task*/
    localparam string Name = "copies_refetch_write";
    int unsigned set = 11;
    line_t x = make_line(set, 6301);
    int way;
    int unsigned reads_before;
    longint unsigned accepted;
    send_percent = 100;
    msg_ready_percent = 100;

    mram_line(x, set, 1);
    mram_way_of(x, set, way);
    expect_that(way >= SRAM_WAYS, $sformatf("%s: %h is not in MRAM", Name, x));
    tb_bank_pkg::wr_ready_percent = 0;
    run_step(MAINT_CLEAN_SET_WAY, set, way, accepted);
    tick(200);
    expect_that(evicting(x), $sformatf("%s: the clean of %h left no eviction entry", Name, x));

    reads_before = memory_reads(x);
    flip_set_rows(set, random_flips(3));
    push_kind(1, OP_LOAD, x);
    tick(400);
    expect_that(memory_reads(x) == reads_before, $sformatf(
                "%s: %h was read from memory before memory took its write", Name, x));
    expect_that(!core_idle(1), $sformatf("%s: the read of %h ended before the write", Name, x));

    tb_bank_pkg::wr_ready_percent = 80;
    wait_core(1);
    wait_steps_idle();
    expect_that(memory_reads(x) == reads_before + 1 && !last_poison[1], $sformatf(
                "%s: %h was read %0d times from memory, poison %0d", Name, x,
                memory_reads(x) - reads_before, last_poison[1]));
    evict_all();
    read_back('{x});
  endtask

  // EVICTION ENTRY AGAINST A SET/WAY CLEAN
  // A power step cleans dirty X while memory takes no write, so X stays clean in its way and its
  // data waits in an eviction entry. A set/way clean of the same way from the maintenance port
  // must not end before memory holds that data.
  task automatic test_copies_evict_setway();
    /*verilator no_inline_task*/
    localparam string Name = "copies_evict_setway";
    int unsigned set = 13;
    line_t x = make_line(set, 6401);
    int way;
    longint unsigned accepted;
    send_percent = 100;

    mram_line(x, set, 1);
    mram_way_of(x, set, way);
    expect_that(way >= SRAM_WAYS, $sformatf("%s: %h is not in MRAM", Name, x));
    tb_bank_pkg::wr_ready_percent = 0;
    run_step(MAINT_CLEAN_SET_WAY, set, way, accepted);
    tick(200);
    expect_that(evicting(x), $sformatf("%s: the step's clean of %h left no eviction entry", Name,
                                       x));

    start_maint(MAINT_CLEAN_SET_WAY, set, way, '0);
    tick(400);
    expect_that(maint_done_cycle == 0 || maint_memory_clean, $sformatf(
                "%s: the set/way clean ended while memory still held an older %h", Name, x));
    tb_bank_pkg::wr_ready_percent = 80;
    wait_background(Name);
    wait_steps_idle();
    expect_that(maint_memory_clean, $sformatf(
                "%s: memory did not hold the latest data of %h at op_done", Name, x));
    read_back('{x});
  endtask
