// Tests of the power and maintenance hooks of tb_bank, included inside the module.

  localparam int TAG_BITS = LINE_ADDR_W - BANK_W - SET_W;

  // HOOK DRIVERS
  // Inputs change just after a rising edge, and a handshake completes on the edge that sees
  // ready with valid.
  task automatic run_step(input maint_op_e op, input int unsigned set, input int unsigned way,
                          output longint unsigned accepted);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    pwr_if.step_op = op;
    pwr_if.step_set = SET_W'(set);
    pwr_if.step_way = WAY_W'(way);
    pwr_if.step_valid = 1'b1;
    do begin
      @(posedge clk);
      if (cycle - start > 20000) fail($sformatf("step %s of set %0d way %0d was never accepted",
                                                op.name(), set, way));
    end while (!pwr_if.step_ready);
    accepted = cycle;
    #1;
    pwr_if.step_valid = 1'b0;
  endtask

  task automatic steps_on_set(input maint_op_e op, input int unsigned set);
    /*verilator no_inline_task*/
    longint unsigned accepted;
    for (int way = 0; way < NUM_WAYS; way++) run_step(op, set, way, accepted);
  endtask

  task automatic wait_steps_idle();
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    tick();
    while (!pwr_if.steps_idle) begin
      if (cycle - start > 20000) fail("steps_idle never rose");
      tick();
    end
  endtask

  typedef struct {
    logic [MRAM_WAYS-1:0][TAG_BITS-1:0] tag;
    logic [MRAM_WAYS-1:0] line_valid;
    logic [MRAM_WAYS-1:0] dirty;
    logic [MRAM_WAYS-1:0] poison;
    logic [MRAM_WAYS-1:0] retired;
  } tag_row_t;

  task automatic read_tag_row(input int unsigned set, output tag_row_t row);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    pwr_if.tag_rd_set = SET_W'(set);
    pwr_if.tag_rd_valid = 1'b1;
    do begin
      @(posedge clk);
      if (cycle - start > 2000) fail($sformatf("tag read of set %0d was never accepted", set));
    end while (!pwr_if.tag_rd_ready);
    #1;
    pwr_if.tag_rd_valid = 1'b0;
    start = cycle;
    while (!pwr_if.tag_rsp_valid) begin
      if (cycle - start > 100) fail($sformatf("tag read of set %0d got no response", set));
      @(posedge clk);
    end
    row.tag = pwr_if.tag_rsp_tag;
    row.line_valid = pwr_if.tag_rsp_line_valid;
    row.dirty = pwr_if.tag_rsp_dirty;
    row.poison = pwr_if.tag_rsp_poison;
    row.retired = pwr_if.tag_rsp_retired;
    #1;
  endtask

  task automatic write_tag_row(input int unsigned set, input tag_row_t row);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    pwr_if.tag_wr_set = SET_W'(set);
    pwr_if.tag_wr_tag = row.tag;
    pwr_if.tag_wr_line_valid = row.line_valid;
    pwr_if.tag_wr_dirty = row.dirty;
    pwr_if.tag_wr_poison = row.poison;
    pwr_if.tag_wr_retired = row.retired;
    pwr_if.tag_wr_valid = 1'b1;
    do begin
      @(posedge clk);
      if (cycle - start > 2000) fail($sformatf("tag write of set %0d was never accepted", set));
    end while (!pwr_if.tag_wr_ready);
    #1;
    pwr_if.tag_wr_valid = 1'b0;
  endtask

  // The tag of a line as the bank keeps it, above the set.
  function automatic logic [TAG_BITS-1:0] tag_of(input line_t line);
    return line[LINE_ADDR_W-1-:TAG_BITS];
  endfunction

  // IDLE
  // bank_idle stays low while a response waits at the port or an MRAM write is queued.
  task automatic test_pwr_idle();
    /*verilator no_inline_task*/
    line_t x = make_line(3, 1701);
    longint unsigned start;
    send_percent = 100;
    tick(20);
    expect_that(pwr_if.bank_idle, "pwr_idle: bank not idle after reset");
    msg_ready_percent = 0;
    push_kind(0, OP_LOAD, x);
    start = cycle;
    while (port_if.msg_valid[0] == 1'b0) begin
      if (cycle - start > 2000) fail("pwr_idle: no response reached the port");
      tick();
    end
    for (int i = 0; i < 50; i++) begin
      expect_that(!pwr_if.bank_idle, "pwr_idle: idle while a response waits at the port");
      tick();
    end
    msg_ready_percent = 100;
    wait_all();
    start = cycle;
    while (!pwr_if.bank_idle) begin
      if (cycle - start > 2000) fail("pwr_idle: bank never idle after the traffic");
      tick();
    end
    $display("pwr_idle: idle %0d cycles after the last response", cycle - start);
    do_op(0, OP_EVICT, x);
    tick(100);
    expect_that(pwr_if.bank_idle, "pwr_idle: bank not idle after the Evict");
  endtask

  // Every cycle of every test: an idle bank has nothing queued, in flight or waiting.
  always @(posedge clk) begin
    if (rst_n && pwr_if.bank_idle) begin
      if (port_if.msg_valid != '0 || dut.mram_if.occupancy != '0
          || dut.mram_if.rd_space != MRAM_RQ_ENTRIES || dut.p1.pass.valid || dut.p2.pass.valid
          || dut.p3.pass.valid || dut.p4.pass.valid || dut.evict_valid != '0
          || dut.await_valid != '0 || dut.replay_valid != '0)
        fail("bank_idle high with work in the bank");
    end
  end

  // WAY PAIRS
  // Pair 0 leaves allocation, a core whose SRAM mask names only that pair falls back to MRAM,
  // and pair_busy follows the MSHRs and the swaps in flight that name a way of the pair.
  int unsigned pair_allocations[SRAM_PAIRS];
  int unsigned pair_busy_cycles[SRAM_PAIRS];

  always @(posedge clk) begin
    if (rst_n) begin
      automatic logic [SRAM_PAIRS-1:0] expected = '0;
      for (int m = 0; m < MSHRS; m++) begin
        if (dut.mshr[m].valid && dut.mshr[m].hold_way && dut.mshr[m].allocate && dut.mshr[m].way < SRAM_WAYS)
          expected[dut.mshr[m].way/2] = 1'b1;
      end
      if (dut.q_mshr_cmd.cmd == bt_bank_pkg::MSHR_CMD_ALLOC && dut.q_mshr_cmd.entry.hold_way
          && dut.q_mshr_cmd.entry.allocate && dut.q_mshr_cmd.entry.way < SRAM_WAYS)
        expected[dut.q_mshr_cmd.entry.way/2] = 1'b1;
      for (int b = 0; b < MIGRATE_BUFFERS; b++) begin
        if (dut.u_pipe.u_migrate.u_engine.phase_q[b] != bt_migrate_pkg::PHASE_FREE
            && !dut.u_pipe.u_migrate.u_engine.demote_q[b])
          expected[dut.u_pipe.u_migrate.u_engine.sram_way_q[b][1]] = 1'b1;
      end
      if (pwr_if.pair_busy != expected)
        fail($sformatf("pair_busy %b, the MSHRs and swaps name pairs %b", pwr_if.pair_busy,
                       expected));
      for (int p = 0; p < SRAM_PAIRS; p++) if (pwr_if.pair_busy[p]) pair_busy_cycles[p]++;
      if (dut.q_mshr_cmd.cmd == bt_bank_pkg::MSHR_CMD_ALLOC && dut.q_mshr_cmd.entry.allocate
          && dut.q_mshr_cmd.entry.way < SRAM_WAYS) begin
        pair_allocations[dut.q_mshr_cmd.entry.way/2]++;
        if (pwr_if.pair_off_req[dut.q_mshr_cmd.entry.way/2])
          fail($sformatf("way %0d allocated while its pair is off", dut.q_mshr_cmd.entry.way));
      end
    end
  end

  task automatic test_pwr_pairs();
    /*verilator no_inline_task*/
    line_t footprint[$];
    line_t x = make_line(6, 1801);
    send_percent = 85;
    footprint_of('{2, 6}, 12, footprint);
    random_traffic(400, footprint, 60);
    wait_all();
    expect_that(pair_busy_cycles[0] != 0 && pair_busy_cycles[1] != 0,
                "pwr_pairs: a pair was never named by an MSHR before gating");

    pwr_if.pair_off_req = 2'b01;
    foreach (pair_allocations[p]) pair_allocations[p] = 0;
    random_traffic(800, footprint, 60);
    wait_all();
    $display("pwr_pairs: allocations with pair 0 off: pair 0 %0d, pair 1 %0d",
             pair_allocations[0], pair_allocations[1]);
    expect_that(pair_allocations[1] != 0, "pwr_pairs: no SRAM allocation in the pair left on");

    // a store of core 0, whose SRAM ways are only the gated pair, falls back to MRAM
    cfg.sram_way_mask[0] = 4'b0011;
    tick(2);
    do_op(0, OP_STORE, x);
    do_op(0, OP_EVICT, x);
    cfg.sram_way_mask[0] = '1;
    pwr_if.pair_off_req = '0;
    tick(2);
    evict_all();
    read_back(footprint);
    read_back('{x});
    pair_drain_during_swap();
  endtask

  // STEPS AGAINST AN AWAKE REPLAY REQUEST
  // A step whose line a waiting request holds is refused and runs again. Once the blocker has
  // gone, the woken request must still get into P0 between the step's attempts, or the step and
  // the request wait on each other for ever (seen as a pair drain that never ended).
  task automatic test_pwr_step_replay();
    /*verilator no_inline_task*/
    line_t x = make_line(5, 1901);
    longint unsigned accepted;
    longint unsigned released_at;
    send_percent = 100;
    do_op(0, OP_STORE, x);

    // core 0 holds its snoop answer, so the store of core 2 waits behind the read of core 1
    answer_hold[0] = 1'b1;
    push_kind(1, OP_LOAD, x);
    tick(40);
    push_kind(2, OP_STORE, x);
    tick(40);
    expect_that(dut.replay_valid != '0, "pwr_step_replay: no request waits in the replay buffer");
    fork
      begin
        tick(300);
        answer_hold[0] = 1'b0;
        released_at = cycle;
      end
    join_none
    pwr_if.pair_off_req = 2'b01;
    for (int way = 0; way < NUM_WAYS; way++)
      run_step(MAINT_CLEAN_INV_SET_WAY, 5, way, accepted);
    $display("pwr_step_replay: last step accepted %0d cycles after the snoop answer was let go",
             accepted - released_at);
    wait_all();
    wait_steps_idle();
    expect_that(dut.replay_valid == '0, "pwr_step_replay: a request still waits after the steps");
    pwr_if.pair_off_req = '0;
    tick(2);
    evict_all();
    read_back('{x});
  endtask

  // QUIESCE
  // No core request enters P0 while quiesce_req is high, and quiesced rises once the rest has
  // finished.
  bit quiesce_watch = 0;

  always @(posedge clk) begin
    if (rst_n && quiesce_watch && dut.p0.pass.valid
        && dut.p0.pass.source == bt_bank_pkg::SOURCE_CORE)
      fail("core request taken while quiesce_req is high");
  end

  task automatic test_pwr_quiesce();
    /*verilator no_inline_task*/
    line_t footprint[$];
    longint unsigned start;
    int unsigned queued;
    send_percent = 100;
    footprint_of('{1, 5, 9}, 10, footprint);
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 24; i++) push(i % NUM_CORES, random_op(i % NUM_CORES, footprint));
      tick(10 + 7 * round);
      pwr_if.quiesce_req = 1'b1;
      #1;
      quiesce_watch = 1;
      start = cycle;
      while (!pwr_if.quiesced) begin
        if (cycle - start > 5000) fail("pwr_quiesce: quiesced never rose");
        tick();
      end
      queued = 0;
      for (int core = 0; core < NUM_CORES; core++) queued += dut.u_inq.count[core];
      $display("pwr_quiesce: round %0d quiesced after %0d cycles with %0d requests held in the input queues",
               round, cycle - start, queued);
      for (int i = 0; i < 100; i++) begin
        if (!pwr_if.quiesced)
          $display("pwr_quiesce: p1-p4 %b%b%b%b p0 %b source %0d, evict %b await %b replay %b refetch %b%b%b, MRAM occupancy %0d read space %0d",
                   dut.p1.pass.valid, dut.p2.pass.valid, dut.p3.pass.valid, dut.p4.pass.valid,
                   dut.p0.pass.valid, dut.p0.pass.source, dut.evict_valid, dut.await_valid,
                   dut.replay_valid, dut.refetch_busy, dut.refetch_drop, dut.refetch_read,
                   dut.mram_if.occupancy, dut.mram_if.rd_space);
        expect_that(pwr_if.quiesced, "pwr_quiesce: quiesced fell while quiesce_req was high");
        tick();
      end
      quiesce_watch = 0;
      pwr_if.quiesce_req = 1'b0;
      tick();
      expect_that(!pwr_if.quiesced, "pwr_quiesce: quiesced stayed high without quiesce_req");
      wait_all();
    end
    evict_all();
    read_back(footprint);
  endtask

  // SNOOP FILTER EMPTY
  task automatic test_pwr_sf_empty();
    /*verilator no_inline_task*/
    line_t x = make_line(2, 1901);
    line_t y = make_line(7, 1902);
    send_percent = 100;
    tick(5);
    expect_that(pwr_if.sf_empty, "pwr_sf_empty: filter not empty after reset");
    do_op(0, OP_LOAD, x);
    tick(2);
    expect_that(!pwr_if.sf_empty, "pwr_sf_empty: empty while core 0 holds a line");
    do_op(1, OP_LOAD, x);
    do_op(2, OP_STORE, y);
    do_op(0, OP_EVICT, x);
    tick(2);
    expect_that(!pwr_if.sf_empty, "pwr_sf_empty: empty while cores 1 and 2 hold lines");
    do_op(1, OP_EVICT, x);
    do_op(2, OP_EVICT, y);
    tick(2);
    expect_that(pwr_if.sf_empty, "pwr_sf_empty: filter not empty after every line was dropped");
    begin
      line_t footprint[$];
      footprint_of('{1, 3, 5, 7}, 12, footprint);
      random_traffic(600, footprint, 60);
      wait_all();
      expect_that(!pwr_if.sf_empty || held_count[0] + held_count[1] + held_count[2]
                  + held_count[3] == 0, "pwr_sf_empty: empty while cores hold lines");
      evict_all();
      tick(2);
      expect_that(pwr_if.sf_empty, "pwr_sf_empty: filter not empty after evicting everything");
    end
  endtask

  // SET/WAY STEPS AND THE MAINTENANCE PORT
  task automatic dirty_in_l2(input int core, input line_t line);
    /*verilator no_inline_task*/
    do_op(core, OP_STORE, line);
    do_op(core, OP_EVICT, line);
  endtask

  task automatic test_pwr_steps();
    /*verilator no_inline_task*/
    int unsigned set = 5;
    line_t x = make_line(set, 2001);
    line_t y = make_line(set, 2002);
    int unsigned reads_before;
    longint unsigned accepted;
    longint unsigned released;
    send_percent = 100;

    // clean: memory gets the data and the line stays
    dirty_in_l2(0, x);
    steps_on_set(MAINT_CLEAN_SET_WAY, set);
    wait_steps_idle();
    expect_that(memory_line(x) == golden_line(x), "pwr_steps: clean left memory stale");
    reads_before = memory_reads(x);
    do_op(1, OP_LOAD, x);
    expect_that(memory_reads(x) == reads_before, "pwr_steps: clean dropped the line");
    do_op(1, OP_EVICT, x);

    // clean-invalidate: memory gets the data and the line leaves
    dirty_in_l2(2, x);
    steps_on_set(MAINT_CLEAN_INV_SET_WAY, set);
    wait_steps_idle();
    expect_that(memory_line(x) == golden_line(x), "pwr_steps: clean-invalidate left memory stale");
    reads_before = memory_reads(x);
    do_op(3, OP_LOAD, x);
    expect_that(memory_reads(x) == reads_before + 1, "pwr_steps: clean-invalidate kept the line");
    do_op(3, OP_EVICT, x);

    // invalidate: the dirty data is dropped and memory's copy is read again
    dirty_in_l2(0, x);
    steps_on_set(MAINT_INVALIDATE_SET_WAY, set);
    golden[x] = memory_line(x);
    bump(x);
    reads_before = memory_reads(x);
    do_op(1, OP_LOAD, x);
    expect_that(memory_reads(x) == reads_before + 1, "pwr_steps: invalidate kept the line");
    do_op(1, OP_EVICT, x);

    // a step on a line an MSHR holds waits for it
    do_op(0, OP_LOAD, y);
    do_op(0, OP_STORE, y);
    answer_hold[0] = 1;
    push_kind(1, OP_LOAD, y);
    while (answer_queue[0].size() == 0) tick();
    tick(20);
    fork
      begin
        for (int way = 0; way < NUM_WAYS; way++) begin
          run_step(MAINT_CLEAN_INV_SET_WAY, set, way, accepted);
        end
      end
      begin
        tick(200);
        released = cycle;
        answer_hold[0] = 0;
      end
    join
    expect_that(accepted > released, "pwr_steps: the steps finished while an MSHR held a line of the set");
    wait_all();
    wait_steps_idle();
    evict_all();
    read_back('{x, y});
  endtask

  task automatic test_maint_ops();
    /*verilator no_inline_task*/
    int unsigned set = 9;
    line_t x = make_line(set, 2101);
    longint unsigned start;
    int unsigned done_count;
    send_percent = 100;
    dirty_in_l2(0, x);
    for (int way = 0; way < NUM_WAYS; way++) begin
      maint_if.op = MAINT_CLEAN_SET_WAY;
      maint_if.set = SET_W'(set);
      maint_if.way = WAY_W'(way);
      maint_if.op_valid = 1'b1;
      start = cycle;
      do begin
        @(posedge clk);
        if (cycle - start > 2000) fail("maint_ops: operation never accepted");
      end while (!maint_if.op_ready);
      #1;
      maint_if.op_valid = 1'b0;
      done_count = 0;
      start = cycle;
      while (done_count == 0) begin
        if (maint_if.op_done) done_count++;
        if (cycle - start > 5000) fail("maint_ops: no op_done");
        tick();
      end
    end
    expect_that(memory_line(x) == golden_line(x), "maint_ops: clean left memory stale at op_done");

    evict_all();
    read_back('{x});
  endtask

  // Operations offered back to back, as a flush walks a set: one op_done per accepted
  // operation, each after its own write-back.
  task automatic test_maint_flush();
    /*verilator no_inline_task*/
    int unsigned set = 6;
    line_t lines[$];
    int unsigned accepted = 0;
    int unsigned done_count = 0;
    longint unsigned start;
    send_percent = 100;
    for (int i = 0; i < 8; i++) lines.push_back(make_line(set, 2401 + i));
    foreach (lines[i]) begin
      do_op(i % NUM_CORES, OP_STORE, lines[i]);
      do_op(i % NUM_CORES, OP_EVICT, lines[i]);
    end
    fork
      begin
        for (int way = 0; way < NUM_WAYS; way++) begin
          maint_if.op = MAINT_CLEAN_INV_SET_WAY;
          maint_if.set = SET_W'(set);
          maint_if.way = WAY_W'(way);
          maint_if.op_valid = 1'b1;
          start = cycle;
          do begin
            @(posedge clk);
            if (cycle - start > 20000) fail("maint_flush: operation never accepted");
          end while (!maint_if.op_ready);
          accepted++;
          #1;
        end
        maint_if.op_valid = 1'b0;
      end
      begin
        start = cycle;
        while (done_count < NUM_WAYS) begin
          @(posedge clk);
          if (maint_if.op_done) done_count++;
          if (cycle - start > 40000) fail($sformatf("maint_flush: %0d op_done pulses for %0d operations", done_count, accepted));
        end
      end
    join
    tick(200);
    expect_that(done_count == NUM_WAYS, $sformatf("maint_flush: %0d op_done pulses for %0d operations",
                                                  done_count, NUM_WAYS));
    foreach (lines[i])
      expect_that(memory_line(lines[i]) == golden_line(lines[i]),
                  $sformatf("maint_flush: line %h stale in memory after the flush", lines[i]));
    read_back(lines);
  endtask

  // MAINTENANCE BY ADDRESS
  task automatic run_maint(input maint_op_e op, input int unsigned set, input int unsigned way,
                           input line_t line, output longint unsigned accepted,
                           output longint unsigned done);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    maint_if.op = op;
    maint_if.set = SET_W'(set);
    maint_if.way = WAY_W'(way);
    maint_if.line = line;
    maint_if.op_valid = 1'b1;
    do begin
      @(posedge clk);
      if (cycle - start > 20000) fail($sformatf("%s of line %h was never accepted", op.name(), line));
    end while (!maint_if.op_ready);
    accepted = cycle;
    #1;
    maint_if.op_valid = 1'b0;
    start = cycle;
    while (!maint_if.op_done) begin
      if (cycle - start > 20000) fail($sformatf("%s of line %h: no op_done", op.name(), line));
      tick();
    end
    done = cycle;
  endtask

  task automatic test_maint_addr();
    /*verilator no_inline_task*/
    int unsigned set = 11;
    line_t x = make_line(set, 2301);
    line_t y = make_line(set, 2302);
    line_t z = make_line(set, 2303);
    int unsigned reads_before;
    int unsigned writes_before;
    int unsigned snoops_before;
    longint unsigned accepted;
    longint unsigned done;
    longint unsigned released;
    send_percent = 100;

    // clean by address: memory gets the L2 copy, which stays
    dirty_in_l2(0, x);
    run_maint(MAINT_CLEAN_ADDR, 0, 0, x, accepted, done);
    expect_that(memory_line(x) == golden_line(x), "maint_addr: clean left memory stale at op_done");
    reads_before = memory_reads(x);
    do_op(1, OP_LOAD, x);
    expect_that(memory_reads(x) == reads_before, "maint_addr: clean dropped the line");
    do_op(1, OP_EVICT, x);

    // clean-invalidate by address: memory gets the L2 copy, which leaves
    dirty_in_l2(2, x);
    run_maint(MAINT_CLEAN_INV_ADDR, 0, 0, x, accepted, done);
    expect_that(memory_line(x) == golden_line(x),
                "maint_addr: clean-invalidate left memory stale at op_done");
    reads_before = memory_reads(x);
    do_op(3, OP_LOAD, x);
    expect_that(memory_reads(x) == reads_before + 1, "maint_addr: clean-invalidate kept the line");
    do_op(3, OP_EVICT, x);

    // a core's dirty copy is snooped: CleanShared leaves it in S, CleanInvalid takes it
    do_op(2, OP_STORE, y);
    snoops_before = snoops_to.exists(key(2, y)) ? snoops_to[key(2, y)] : 0;
    run_maint(MAINT_CLEAN_ADDR, 0, 0, y, accepted, done);
    expect_that(snoops_to[key(2, y)] == snoops_before + 1, "maint_addr: clean did not snoop the owner");
    expect_that(memory_line(y) == golden_line(y), "maint_addr: clean missed the core's dirty data");
    expect_that(state_of(2, y) == ST_S, "maint_addr: clean did not leave the owner in S");
    do_op(2, OP_STORE, y);
    run_maint(MAINT_CLEAN_INV_ADDR, 0, 0, y, accepted, done);
    expect_that(memory_line(y) == golden_line(y),
                "maint_addr: clean-invalidate missed the core's dirty data");
    expect_that(state_of(2, y) == ST_I, "maint_addr: clean-invalidate left the owner's copy");
    do_op(0, OP_LOAD, y);
    do_op(1, OP_LOAD, y);
    run_maint(MAINT_CLEAN_INV_ADDR, 0, 0, y, accepted, done);
    expect_that(state_of(0, y) == ST_I && state_of(1, y) == ST_I,
                "maint_addr: clean-invalidate left a shared copy");

    // a line in neither the L2 nor a core: nothing is written
    writes_before = tb_bank_pkg::total_writes;
    run_maint(MAINT_CLEAN_INV_ADDR, 0, 0, z, accepted, done);
    expect_that(tb_bank_pkg::total_writes == writes_before,
                "maint_addr: an absent line was written");

    // op_done waits for the write response, and the next operation waits for the write
    dirty_in_l2(1, x);
    tb_bank_pkg::hold_release = 64'hFFFF_FFFF_FFFF_FFFF;
    tb_bank_pkg::hold_line = x;
    tb_bank_pkg::hold_armed = 1;
    fork
      run_maint(MAINT_CLEAN_ADDR, 0, 0, x, accepted, done);
      begin
        while (!tb_bank_pkg::hold_active) tick();
        tick(300);
        released = cycle;
        tb_bank_pkg::hold_release = cycle;
      end
    join
    expect_that(done > released, "maint_addr: op_done before the write response");
    // a line whose write-back waits for its response is held by the awaiting list
    dirty_in_l2(1, x);
    tb_bank_pkg::hold_release = 64'hFFFF_FFFF_FFFF_FFFF;
    tb_bank_pkg::hold_armed = 1;
    steps_on_set(MAINT_CLEAN_SET_WAY, set);
    while (!tb_bank_pkg::hold_active) tick();
    fork
      run_maint(MAINT_CLEAN_INV_ADDR, 0, 0, x, accepted, done);
      begin
        tick(300);
        released = cycle;
        tb_bank_pkg::hold_release = cycle;
      end
    join
    expect_that(accepted > released,
                "maint_addr: the operation finished while the line waited for its write response");
    expect_that(memory_line(x) == golden_line(x), "maint_addr: write-back lost");

    // an operation on a line an MSHR holds waits for it
    do_op(0, OP_STORE, y);
    answer_hold[0] = 1;
    push_kind(1, OP_LOAD, y);
    while (answer_queue[0].size() == 0) tick();
    tick(20);
    fork
      run_maint(MAINT_CLEAN_INV_ADDR, 0, 0, y, accepted, done);
      begin
        tick(200);
        released = cycle;
        answer_hold[0] = 0;
      end
    join
    expect_that(accepted > released, "maint_addr: the operation finished while an MSHR held the line");
    expect_that(memory_line(y) == golden_line(y), "maint_addr: the MSHR's dirty data is not in memory");
    wait_all();
    expect_that(state_of(0, y) == ST_I && state_of(1, y) == ST_I,
                "maint_addr: a core kept the line after clean-invalidate");

    // a set/way operation on a line an MSHR holds waits as well
    do_op(2, OP_STORE, z);
    answer_hold[2] = 1;
    push_kind(3, OP_LOAD, z);
    while (answer_queue[2].size() == 0) tick();
    tick(20);
    fork
      for (int way = 0; way < NUM_WAYS; way++) run_maint(MAINT_CLEAN_SET_WAY, set, way, 0, accepted, done);
      begin
        tick(200);
        released = cycle;
        answer_hold[2] = 0;
      end
    join
    expect_that(accepted > released, "maint_addr: set/way steps finished while an MSHR held a line");
    wait_all();
    evict_all();
    read_back('{x, y, z});
  endtask

  // TAG ROWS AND RESTORE
  // A set's MRAM tag row is read, the bank is reset with restore_busy high, and the row is
  // written back before ready: the lines then hit in MRAM with their data.
  task automatic test_pwr_tags();
    /*verilator no_inline_task*/
    int unsigned set = 10;
    line_t lines[$];
    tag_row_t row;
    tag_row_t again;
    int unsigned reads_before;
    longint unsigned writes_before = bt_mram_inject_pkg::writes_done[mram_macro(set)];
    send_percent = 100;
    for (int i = 0; i < 5; i++) lines.push_back(make_line(set, 2201 + i));
    foreach (lines[i]) do_op(i % NUM_CORES, OP_LOAD, lines[i]);
    do_op(0, OP_STORE, lines[0]);
    evict_all();
    while (bt_mram_inject_pkg::writes_done[mram_macro(set)] < writes_before + 5) tick();
    while (!pwr_if.bank_idle) tick();

    read_tag_row(set, row);
    foreach (lines[i]) begin
      bit found = 0;
      for (int w = 0; w < MRAM_WAYS; w++)
        if (row.line_valid[w] && row.tag[w] == tag_of(lines[i])) found = 1;
      expect_that(found, $sformatf("pwr_tags: line %h missing from the tag row", lines[i]));
    end
    expect_that(row.dirty != '0, "pwr_tags: the written-back line is not dirty in the tag row");
    expect_that(pwr_if.sf_empty, "pwr_tags: filter not empty after evicting everything");

    // reset with a restore
    rst_n = 0;
    clear_models();
    pwr_if.restore_busy = 1'b1;
    tick(5);
    rst_n = 1;
    tick(3 * 1024);
    expect_that(!port_if.bank_ready, "pwr_tags: bank_ready rose during the restore");
    write_tag_row(set, row);
    read_tag_row(set, again);
    expect_that(again.tag == row.tag && again.line_valid == row.line_valid
                && again.dirty == row.dirty && again.poison == row.poison
                && again.retired == row.retired, "pwr_tags: tag row read back differs");
    pwr_if.restore_busy = 1'b0;
    while (!ready_seen) tick();
    tick();

    reads_before = 0;
    foreach (lines[i]) reads_before += memory_reads(lines[i]);
    foreach (lines[i]) do_op(i % NUM_CORES, OP_LOAD, lines[i]);
    foreach (lines[i]) reads_before -= memory_reads(lines[i]);
    expect_that(reads_before == 0, "pwr_tags: restored lines were read from memory");
    evict_all();
  endtask

  // DRAIN STEPS UNDER CONTINUOUS TRAFFIC
  // Core 1 stores line x of pair 0 and holds its snoop answers, so the next store of x (core 2)
  // keeps its MSHR on the line and the step of x's way is refused until the eighth time. Cores 2
  // and 3 then keep storing x, each store snooping the core before it, and every fourth store
  // is followed by a write-back. The answer is let go 200 cycles after the eighth refusal. From
  // then on only the requests already in the bank may finish ahead of the step, each within one
  // request time (a memory read at the slowest latency of the memory model, a snoop answer at
  // its longest delay and two pipeline trips with their egress), so the step goes within
  // NUM_CORES request times, and the first new store must wait behind the step. Every other step of the drain is held by at most the NUM_CORES
  // requests in the bank and eight refusals, so it is accepted within (8 + NUM_CORES) request
  // times.
  localparam int unsigned DrainHold = 200;

  bit drain_traffic_on = 0;
  int unsigned drain_rounds[NUM_CORES];
  int unsigned drain_bound_reached = 0;  // times the refusal count of a step reached eight
  int unsigned drain_waiters = 0;  // requests that waited behind a step
  logic drain_first_last = 0;
  logic [31:0] drain_wait_last = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_pipe.u_drain.first.valid && !drain_first_last) drain_bound_reached++;
      drain_first_last = dut.u_pipe.u_drain.first.valid;
      drain_waiters += $countones(32'(dut.replay_step_wait) & ~drain_wait_last);
      drain_wait_last = 32'(dut.replay_step_wait);
    end
  end

  task automatic drain_traffic(input int core, input line_t line);
    /*verilator no_inline_task*/
    while (drain_traffic_on) begin
      do_op(core, OP_STORE, line);
      if (drain_rounds[core] % 4 == 3) do_op(core, OP_EVICT, line);
      drain_rounds[core]++;
    end
  endtask

  task automatic test_pwr_drain_busy();
    /*verilator no_inline_task*/
    int unsigned set = 5;
    line_t x = make_line(set, 1950);
    line_t others[$];
    longint unsigned request_time;
    longint unsigned bound;
    longint unsigned start;
    longint unsigned accepted;
    longint unsigned longest = 0;
    longint unsigned x_accepted = 0;
    longint unsigned released = 0;
    int unsigned rounds_before;
    int unsigned rounds_during;
    send_percent = 100;
    msg_ready_percent = 100;
    answer_delay_max = 20;
    cfg.sram_way_mask[0] = 4'b0001;
    do_op(0, OP_STORE, x);
    do_op(0, OP_EVICT, x);
    cfg.sram_way_mask[0] = '1;
    for (int i = 0; i < 3; i++) begin
      others.push_back(make_line(set, 1960 + i));
      do_op(0, OP_STORE, others[i]);
      do_op(0, OP_EVICT, others[i]);
    end

    request_time = 64'(tb_bank_pkg::fill_latency_max) + 64'(answer_delay_max) + 64'd40;
    bound = (64'd8 + 64'(NUM_CORES)) * request_time + 64'(DrainHold);
    do_op(1, OP_STORE, x);
    answer_hold[1] = 1'b1;
    drain_traffic_on = 1;
    foreach (drain_rounds[core]) drain_rounds[core] = 0;
    for (int core = 2; core < NUM_CORES; core++) begin
      fork
        automatic int traffic_core = core;
        drain_traffic(traffic_core, x);
      join_none
    end
    tick(50);

    fork
      begin
        longint unsigned wait_start = cycle;
        while (drain_bound_reached == 0 && cycle - wait_start < 64'(request_timeout)) tick();
        // The traffic cores are all held at this point, so core 0 sends the new request.
        if (drain_bound_reached != 0) push_kind(0, OP_LOAD, x);
        tick(DrainHold);
        answer_hold[1] = 1'b0;
        released = cycle;
      end
    join_none

    pwr_if.pair_off_req = 2'b01;
    rounds_before = drain_rounds[2] + drain_rounds[3];
    start = cycle;
    while (pwr_if.pair_busy[0]) begin
      if (cycle - start > 64'(request_timeout)) fail("pwr_drain_busy: pair 0 stayed busy");
      tick();
    end
    for (int s = 0; s < SETS; s++) begin
      for (int way = 0; way < 2; way++) begin
        start = cycle;
        run_step(MAINT_CLEAN_INV_SET_WAY, s, way, accepted);
        if (s == int'(set) && way == 0) x_accepted = accepted;
        else if (accepted - start > longest) longest = accepted - start;
      end
    end
    rounds_during = drain_rounds[2] + drain_rounds[3] - rounds_before;
    $display("pwr_drain_busy: the refusal bound was reached %0d times, %0d requests waited behind a step",
             drain_bound_reached, drain_waiters);
    $display("pwr_drain_busy: the step of the line's way was accepted %0d cycles after the answer was let go (request time %0d)",
             x_accepted - released, request_time);
    $display("pwr_drain_busy: longest other step %0d cycles, bound %0d, %0d stores during the drain",
             longest, bound, rounds_during);
    expect_that(drain_bound_reached >= 1 && drain_waiters >= 1,
                "pwr_drain_busy: no step reached its eighth refusal with a request waiting behind it");
    expect_that(released != 0 && x_accepted > released
                && x_accepted - released <= 64'(NUM_CORES) * request_time,
                $sformatf("pwr_drain_busy: the step of the line's way was accepted at %0d, answer let go at %0d",
                          x_accepted, released));
    expect_that(rounds_during >= 3, $sformatf(
                "pwr_drain_busy: only %0d stores during the drain", rounds_during));
    expect_that(longest <= bound, $sformatf(
                "pwr_drain_busy: a drain step took %0d cycles, above the bound of %0d", longest,
                bound));
    drain_traffic_on = 0;
    wait_all();
    answer_delay_max = 3;
    wait_steps_idle();
    pwr_if.pair_off_req = '0;
    tick(2);
    evict_all();
    others.push_back(x);
    read_back(others);
  endtask
