  // TRAINING AND EVICTION EVENTS
  // Each test works on fresh lines of a set of its own and reads the events that the predictor
  // port took while the operation ran. A line's signature is the one of the request that
  // filled it, which is the first request the testbench sent for the line.
  task automatic settle_events();
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    tick(40);
    while (place_if.event_valid) begin
      if (cycle - start > 2000) fail("train: the event queue did not drain");
      tick();
    end
    tick(4);
  endtask

  function automatic string event_text(input place_event_t event_in);
    return $sformatf("sig %03h eviction %0d is_write %0d reuse %s reused %0d", event_in.sig_index,
                     event_in.eviction, event_in.is_write, event_in.reuse.name(), event_in.reused);
  endfunction

  task automatic show_events(input string name, input int unsigned first);
    /*verilator no_inline_task*/
    for (int i = int'(first); i < place_log.size(); i++)
      $display("%s: event %0d: %s", name, i - int'(first), event_text(place_log[i]));
  endtask

  // A demand miss trains the request's own signature as a read of reuse class long.
  task automatic expect_read_miss(input string name, input int unsigned first, input line_t line);
    /*verilator no_inline_task*/
    place_event_t accesses[$];
    show_events(name, first);
    for (int i = int'(first); i < place_log.size(); i++)
      if (!place_log[i].eviction) accesses.push_back(place_log[i]);
    expect_that(accesses.size() == 1, $sformatf("%s: %0d training events of %h, expected 1", name,
                                                accesses.size(), line));
    if (accesses.size() != 1) return;
    expect_that(accesses[0].sig_index == first_sig[line], $sformatf(
                "%s: training event of %h has signature %03h, the request's is %03h", name, line,
                accesses[0].sig_index, first_sig[line]));
    expect_that(!accesses[0].is_write, $sformatf("%s: %h trained as a write", name, line));
    expect_that(accesses[0].reuse == REUSE_LONG, $sformatf(
                "%s: miss of %h trained as %s, not long", name, line, accesses[0].reuse.name()));
  endtask

  // The line leaves once, so exactly one eviction event goes to its signature.
  task automatic expect_one_eviction(input string name, input int unsigned first,
                                     input line_t line, input bit reused);
    /*verilator no_inline_task*/
    place_event_t evictions[$];
    show_events(name, first);
    for (int i = int'(first); i < place_log.size(); i++)
      if (place_log[i].eviction) evictions.push_back(place_log[i]);
    expect_that(evictions.size() == 1, $sformatf("%s: %0d eviction events after %h left, expected 1",
                                                 name, evictions.size(), line));
    if (evictions.size() != 1) return;
    expect_that(evictions[0].sig_index == first_sig[line], $sformatf(
                "%s: eviction event of %h has signature %03h, the line's is %03h", name, line,
                evictions[0].sig_index, first_sig[line]));
    expect_that(evictions[0].reused == reused, $sformatf(
                "%s: eviction event of %h carries reused %0d, the line's bit is %0d", name, line,
                evictions[0].reused, reused));
  endtask

  // READUNIQUE MISS
  task automatic test_train_read_unique();
    /*verilator no_inline_task*/
    line_t x = make_line(3, 3100);
    int unsigned first;
    send_percent = 100;
    cfg.place_learned = 1;
    first = place_log.size();
    do_op(0, OP_STORE, x);
    settle_events();
    expect_read_miss("train_read_unique", first, x);
    cfg.place_learned = 0;
    evict_all();
    read_back('{x});
  endtask

  // CLEANUNIQUE WITH DATA
  // A CleanUnique from a core that the filter does not list is answered with data.
  task automatic test_train_clean_unique();
    /*verilator no_inline_task*/
    line_t x = make_line(4, 3200);
    op_t op = new_op(OP_RAW, x);
    int unsigned first;
    send_percent = 100;
    cfg.place_learned = 1;
    op.raw_opcode = 4'(REQ_CLEAN_UNIQUE);
    first = place_log.size();
    push(0, op);
    wait_core(0);
    expect_that(state_of(0, x) == ST_M, $sformatf(
                "train_clean_unique: core 0 does not hold %h after the CleanUnique", x));
    settle_events();
    expect_read_miss("train_clean_unique", first, x);
    cfg.place_learned = 0;
    evict_all();
    read_back('{x});
  endtask

  // CLEANINVALID WITH NO HOLDER
  task automatic test_evict_clean_invalid();
    /*verilator no_inline_task*/
    line_t x = make_line(5, 3300);
    int unsigned first;
    send_percent = 100;
    cfg.place_learned = 1;
    do_op(0, OP_LOAD, x);
    do_op(0, OP_EVICT, x);
    settle_events();
    first = place_log.size();
    do_op(1, OP_CLEAN_INVALID, x);
    settle_events();
    expect_one_eviction("evict_clean_invalid", first, x, 1'b0);
    cfg.place_learned = 0;
    read_back('{x});
  endtask

  // CLEANINVALID AFTER SNOOPS
  // A second core's load hits the line with no holder to snoop, which sets its reused bit.
  task automatic test_evict_clean_invalid_snoop();
    /*verilator no_inline_task*/
    line_t x = make_line(6, 3400);
    int unsigned first;
    send_percent = 100;
    cfg.place_learned = 1;
    do_op(0, OP_LOAD, x);
    do_op(0, OP_EVICT, x);
    do_op(1, OP_LOAD, x);
    settle_events();
    first = place_log.size();
    do_op(2, OP_CLEAN_INVALID, x);
    settle_events();
    expect_that(state_of(1, x) == ST_I, $sformatf(
                "evict_clean_invalid_snoop: core 1 still holds %h after the CleanInvalid", x));
    expect_one_eviction("evict_clean_invalid_snoop", first, x, 1'b1);
    cfg.place_learned = 0;
    read_back('{x});
  endtask

  // RETIREMENT OF A VALID WAY
  // Every MRAM write of the set fails until a way retires. The only MRAM line of the set is
  // the one whose fill is written, so the retired way holds it.
  task automatic test_evict_retire();
    /*verilator no_inline_task*/
    int unsigned set = 7;
    line_t x = make_line(set, 3500);
    int unsigned first;
    longint unsigned start;
    int unsigned retired_before = retirements;
    send_percent = 100;
    cfg.place_learned = 1;
    first = place_log.size();
    bt_mram_inject_pkg::fail_next_writes(mram_macro(set), 1000);
    do_op(0, OP_LOAD, x);
    start = cycle;
    while (retirements == retired_before && cycle - start < 5000) tick();
    bt_mram_inject_pkg::fail_next_writes(mram_macro(set), 0);
    expect_that(retirements == retired_before + 1, $sformatf(
                "evict_retire: %0d retirements, expected 1", retirements - retired_before));
    do_op(0, OP_EVICT, x);
    settle_events();
    expect_one_eviction("evict_retire", first, x, 1'b0);
    cfg.place_learned = 0;
    read_back('{x});
  endtask

  // REFETCH DROP
  // The line is read by a second core before its MRAM rows are corrupted, so its reused bit is
  // set. Three flips per row are always detected and never corrected.
  task automatic test_evict_refetch();
    /*verilator no_inline_task*/
    int unsigned set = 8;
    line_t x = make_line(set, 3600);
    longint writes_before = bt_mram_inject_pkg::writes_done[mram_macro(set)];
    int unsigned reads_before;
    int unsigned first;
    send_percent = 100;
    cfg.place_learned = 1;
    do_op(0, OP_LOAD, x);
    wait_mram_write(set, writes_before, $sformatf("the fill of %h", x));
    do_op(1, OP_LOAD, x);
    do_op(0, OP_EVICT, x);
    do_op(1, OP_EVICT, x);
    settle_events();
    flip_set_rows(set, random_flips(3));
    reads_before = memory_reads(x);
    first = place_log.size();
    do_op(2, OP_LOAD, x);
    settle_events();
    expect_that(memory_reads(x) == reads_before + 1, $sformatf(
                "evict_refetch: %h was read %0d times from memory, not once", x,
                memory_reads(x) - reads_before));
    expect_one_eviction("evict_refetch", first, x, 1'b1);
    cfg.place_learned = 0;
    evict_all();
    read_back('{x});
  endtask

  // HIT THAT WAITS FOR A SNOOP
  // Core 1's load hits the line while core 0 holds it exclusively, so the bank snoops core 0
  // before it answers. The load is still the line's first hit after its fill.
  task automatic test_evict_snoop_hit_reused();
    /*verilator no_inline_task*/
    line_t x = make_line(9, 3700);
    int unsigned first;
    send_percent = 100;
    cfg.place_learned = 1;
    do_op(0, OP_LOAD, x);
    expect_that(state_of(0, x) == ST_E, $sformatf(
                "evict_snoop_hit_reused: core 0 was not granted E on %h", x));
    do_op(1, OP_LOAD, x);
    do_op(0, OP_EVICT, x);
    do_op(1, OP_EVICT, x);
    settle_events();
    first = place_log.size();
    do_op(2, OP_CLEAN_INVALID, x);
    settle_events();
    expect_one_eviction("evict_snoop_hit_reused", first, x, 1'b1);
    cfg.place_learned = 0;
    read_back('{x});
  endtask

  // SCRUB DROP
  // The patrol finds three flips in a clean MRAM line, which it cannot correct, and drops it.
  task automatic test_evict_scrub_drop();
    /*verilator no_inline_task*/
    int unsigned set = 10;
    line_t x = make_line(set, 3800);
    int unsigned first;
    tag_row_t row;
    send_percent = 100;
    cfg.place_learned = 1;
    mram_line(x, set, 0);
    flip_set_rows(set, random_flips(3));
    settle_events();
    first = place_log.size();
    scrub_on();
    wait_report(ERR_UNCORRECTABLE, ERR_STORE_MRAM_DATA, x, "clean line");
    wait_scrub_free(x);
    scrub_off();
    settle_events();
    read_tag_row(set, row);
    expect_that(!row_holds(row, x), $sformatf("evict_scrub_drop: %h was kept", x));
    expect_one_eviction("evict_scrub_drop", first, x, 1'b0);
    cfg.place_learned = 0;
    read_back('{x});
  endtask

  // WRITEBACK THAT MOVES AN MRAM LINE
  // A WriteBack that hits an MRAM line at the write-queue threshold moves the line to SRAM
  // without a fill, so the line keeps its signature and the WriteBack sets its reused bit. A
  // threshold of 0 holds the queue at or above it whatever the queue holds.
  localparam int ARRAY_STATE_W = $bits(way_state_t);
  localparam int ARRAY_STATE_CODE_W = ARRAY_STATE_W + secded_check_w(ARRAY_STATE_W);

  task automatic peek_array(input int ram, input int unsigned row,
                            output bt_sram_inject_pkg::row_mask_t data);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    bt_sram_inject_pkg::peek(ram, row);
    while (bt_sram_inject_pkg::pending(ram)) begin
      if (cycle - start > 100) fail($sformatf("move: RAM %s did not take the peek",
                                              bt_sram_inject_pkg::instance_path[ram]));
      tick();
    end
    data = bt_sram_inject_pkg::peek_data[ram];
  endtask

  // Ways of the set with a valid state and the line's tag, read from the array models.
  task automatic ways_holding(input line_t line, input int unsigned set, output int ways[$]);
    /*verilator no_inline_task*/
    bt_sram_inject_pkg::row_mask_t row;
    way_state_t stored[NUM_WAYS];
    int ram;
    ways.delete();
    ram = bt_sram_inject_pkg::find($sformatf(".u_pipe.u_arrays.u_state.g_ram[%0d].", set % 4));
    peek_array(ram, set / 4, row);
    for (int w = 0; w < NUM_WAYS; w++)
      stored[w] = way_state_t'(row[w*ARRAY_STATE_CODE_W+:ARRAY_STATE_W]);
    for (int w = 0; w < NUM_WAYS; w++) begin
      ram = bt_sram_inject_pkg::find($sformatf(".u_pipe.u_arrays.g_tag[%0d].", w));
      peek_array(ram, set, row);
      if (stored[w].state != MESI_I && row[SIG_INDEX_W+:TAG_BITS] == tag_of(line))
        ways.push_back(w);
    end
  endtask

  task automatic expect_region(input string name, input line_t line, input int unsigned set,
                               input bit in_sram, input string when);
    /*verilator no_inline_task*/
    int ways[$];
    string listed = "";
    ways_holding(line, set, ways);
    foreach (ways[i]) listed = {listed, $sformatf(" %0d", ways[i])};
    $display("%s: %h is held in way(s)%s %s", name, line, listed, when);
    expect_that(ways.size() == 1, $sformatf("%s: %h is held in %0d ways %s, expected 1", name,
                                            line, ways.size(), when));
    if (ways.size() != 1) return;
    expect_that((ways[0] < SRAM_WAYS) == in_sram, $sformatf(
                "%s: %h sits in way %0d %s, expected an %s way", name, line, ways[0], when,
                in_sram ? "SRAM" : "MRAM"));
  endtask

  // The line is filled in MRAM by a ReadShared miss of an untrained signature, then written back
  // by its owner or only evicted, and finally invalidated by another core's CleanInvalid.
  task automatic move_sequence(input string name, input int unsigned set, input int unsigned tag,
                               input bit at_threshold, input bit write_back);
    /*verilator no_inline_task*/
    line_t x = make_line(set, tag);
    longint writes_before = bt_mram_inject_pkg::writes_done[mram_macro(set)];
    bit moves = at_threshold && write_back;
    place_event_t accesses[$];
    int unsigned evictions = 0;
    int ways[$];
    int unsigned first;

    // fill in MRAM by the static rule
    do_op(0, OP_LOAD, x);
    wait_mram_write(set, writes_before, $sformatf("the fill of %h", x));
    expect_that(state_of(0, x) == ST_E, $sformatf("%s: core 0 was not granted E on %h", name, x));
    expect_region(name, x, set, 1'b0, "after its fill");
    if (write_back) do_op(0, OP_STORE, x);
    settle_events();

    // write queue
    if (at_threshold) cfg.wq_threshold = 5'd0;
    tick(4);
    expect_that(dut.mram_if.over_threshold == at_threshold, $sformatf(
                "%s: the bank sees the write queue %s the threshold", name,
                dut.mram_if.over_threshold ? "at or above" : "below"));

    // WriteBack or Evict
    first = place_log.size();
    mark_events();
    do_op(0, OP_EVICT, x);
    settle_events();
    show_events(name, first);
    for (int i = int'(first); i < place_log.size(); i++)
      if (place_log[i].eviction) evictions++;
      else accesses.push_back(place_log[i]);
    expect_that(evictions == 0, $sformatf("%s: %0d eviction events while %h stayed", name,
                                          evictions, x));
    expect_that(accesses.size() == (write_back ? 1 : 0), $sformatf(
                "%s: %0d training events of %h, expected %0d", name, accesses.size(), x,
                write_back ? 1 : 0));
    if (write_back && accesses.size() == 1) begin
      expect_that(accesses[0].sig_index == first_sig[x], $sformatf(
                  "%s: WriteBack of %h trained signature %03h, the line's is %03h", name, x,
                  accesses[0].sig_index, first_sig[x]));
      expect_that(accesses[0].is_write, $sformatf("%s: WriteBack of %h trained as a read", name,
                                                  x));
      expect_that(accesses[0].reuse == REUSE_MEDIUM, $sformatf(
                  "%s: WriteBack hit of MRAM line %h trained as %s, not medium", name, x,
                  accesses[0].reuse.name()));
    end
    expect_that(events_since(EV_WRITE_HIT_SRAM) == (moves ? 1 : 0)
                && events_since(EV_WRITE_HIT_MRAM) == (write_back && !moves ? 1 : 0), $sformatf(
                "%s: %0d SRAM and %0d MRAM write hits for %h", name,
                events_since(EV_WRITE_HIT_SRAM), events_since(EV_WRITE_HIT_MRAM), x));
    expect_region(name, x, set, moves, write_back ? "after the WriteBack" : "after the Evict");
    cfg.wq_threshold = 5'd12;
    tick(4);

    // invalidation
    first = place_log.size();
    do_op(1, OP_CLEAN_INVALID, x);
    settle_events();
    expect_one_eviction(name, first, x, write_back);
    ways_holding(x, set, ways);
    expect_that(ways.size() == 0, $sformatf("%s: %h is still held in way %0d after the CleanInvalid",
                                            name, x, ways.size() != 0 ? ways[0] : -1));
    read_back('{x});
    evict_all();
  endtask

  task automatic test_move_reused();
    /*verilator no_inline_task*/
    send_percent = 100;
    cfg.place_learned = 1;
    move_sequence("move_reused", 11, 3900, 1'b1, 1'b1);
    move_sequence("move_reused below threshold", 12, 3910, 1'b0, 1'b1);
    move_sequence("move_reused no hit", 13, 3920, 1'b1, 1'b0);
    cfg.place_learned = 0;
  endtask

  // DEMOTION DROPPED FOR AN UNCORRECTABLE LINE
  // The four SRAM lines of the set are clean and reused, so the fill that pushes one out
  // demotes it. Their data rows hold a double-bit error, so the demotion drops the line, which
  // then leaves the L2 like an evicted one.
  task automatic test_evict_demote_drop();
    /*verilator no_inline_task*/
    int unsigned set = 14;
    line_t live[$];
    line_t gone[$];
    line_t newcomer = make_line(set, 4010);
    int ways[$];
    int unsigned first;
    send_percent = 100;
    cfg.place_learned = 1;

    // core 1 has no MRAM way, and core 3's read is the hit
    cfg.mram_way_mask[1] = '0;
    for (int i = 0; i < SRAM_WAYS; i++) begin
      live.push_back(make_line(set, 4000 + i));
      do_op(1, OP_LOAD, live[i]);
      do_op(1, OP_EVICT, live[i]);
      do_op(3, OP_LOAD, live[i]);
      do_op(3, OP_EVICT, live[i]);
    end
    cfg.mram_way_mask[1] = '1;
    settle_events();
    p5_flip_set(set);

    first = place_log.size();
    do_op(2, OP_STORE, newcomer);
    wait_migrate_idle();
    settle_events();
    foreach (live[i]) begin
      ways_holding(live[i], set, ways);
      if (ways.size() == 0) gone.push_back(live[i]);
    end
    expect_that(gone.size() == 1, $sformatf("evict_demote_drop: %0d lines of set %0d left, expected 1",
                                            gone.size(), set));
    if (gone.size() == 1) expect_one_eviction("evict_demote_drop", first, gone[0], 1'b1);
    cfg.place_learned = 0;
    evict_all();
    live.push_back(newcomer);
    read_back(live);
  endtask
