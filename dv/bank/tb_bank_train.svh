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
