// Tests of the patrol scrub and the error reports of tb_bank, included inside the module.

  // REPORT LOG
  err_report_t report_log[$];

  always @(posedge clk) if (rst_n && err_report.valid) report_log.push_back(err_report);

  function automatic bit reported(input err_type_e kind, input err_store_e store, input line_t line);
    foreach (report_log[i])
      if (report_log[i].kind == kind && report_log[i].store == store && report_log[i].line == line)
        return 1;
    return 0;
  endfunction

  task automatic wait_report(input err_type_e kind, input err_store_e store, input line_t line,
                             input string what);
    longint unsigned start = cycle;
    while (!reported(kind, store, line)) begin
      if (cycle - start > 40000) fail($sformatf("scrub: no %s report for line %h (%s)", kind.name(),
                                                line, what));
      tick();
    end
  endtask

  function automatic bit scrub_holds(input line_t line);
    for (int m = 0; m < MSHRS; m++)
      if (dut.mshr[m].valid && dut.mshr[m].scrub && dut.mshr[m].line == line) return 1;
    return 0;
  endfunction

  task automatic wait_scrub_free(input line_t line);
    longint unsigned start = cycle;
    while (scrub_holds(line)) begin
      if (cycle - start > 5000) fail($sformatf("scrub: MSHR of line %h never freed", line));
      tick();
    end
  endtask

  function automatic bit row_holds(input tag_row_t row, input line_t line);
    for (int w = 0; w < MRAM_WAYS; w++)
      if (row.line_valid[w] && row.tag[w] == tag_of(line)) return 1;
    return 0;
  endfunction

  function automatic bit row_poison(input tag_row_t row, input line_t line);
    for (int w = 0; w < MRAM_WAYS; w++)
      if (row.line_valid[w] && row.tag[w] == tag_of(line)) return row.poison[w];
    return 0;
  endfunction

  // A clean line placed in MRAM by a read, and a dirty one written back over it.
  task automatic mram_line(input line_t line, input int unsigned set, input bit dirty);
    longint writes_before = bt_mram_inject_pkg::writes_done[mram_macro(set)];
    do_op(0, OP_LOAD, line);
    wait_mram_write(set, writes_before, $sformatf("the fill of %h", line));
    if (dirty) begin
      do_op(0, OP_STORE, line);
      writes_before = bt_mram_inject_pkg::writes_done[mram_macro(set)];
      do_op(0, OP_EVICT, line);
      wait_mram_write(set, writes_before, $sformatf("the WriteBack of %h", line));
    end else begin
      do_op(0, OP_EVICT, line);
    end
  endtask

  task automatic scrub_on();
    cfg.scrub_interval = 32'd20;
    cfg.scrub_en = 1'b1;
  endtask

  task automatic scrub_off();
    cfg.scrub_en = 1'b0;
    tick(100);
  endtask

  // The scrub corrects one and two flipped bits and rewrites the line, so a later read finds
  // it clean.
  task automatic scrub_corrects(input int unsigned set, input int unsigned tag,
                                input int unsigned flips);
    line_t x = make_line(set, tag);
    longint writes_before;
    int unsigned reads_before;
    mram_line(x, set, 0);
    flip_set_rows(set, random_flips(flips));
    writes_before = bt_mram_inject_pkg::writes_done[mram_macro(set)];
    scrub_on();
    wait_report(ERR_CORRECTED, ERR_STORE_MRAM_DATA, x, $sformatf("%0d flips", flips));
    wait_scrub_free(x);
    wait_mram_write(set, writes_before, $sformatf("the scrub rewrite of %h", x));
    scrub_off();
    mark_events();
    reads_before = memory_reads(x);
    do_op(1, OP_LOAD, x);
    expect_that(events_since(EV_ECC_CORRECTED) == 0,
                $sformatf("scrub: line %h with %0d flips still had an error after the scrub", x,
                          flips));
    expect_that(memory_reads(x) == reads_before,
                $sformatf("scrub: corrected line %h was read from memory", x));
    do_op(1, OP_EVICT, x);
  endtask

  task automatic test_scrub();
    line_t dirty_line = make_line(14, 1503);
    line_t clean_line = make_line(15, 1504);
    line_t written = make_line(12, 1505);
    tag_row_t row;
    int unsigned reads_before;
    longint unsigned scrub_freed;
    longint unsigned store_done;
    send_percent = 100;

    scrub_corrects(13, 1501, 1);
    scrub_corrects(13, 1502, 2);

    // dirty and uncorrectable: poisoned in place
    mram_line(dirty_line, 14, 1);
    flip_set_rows(14, random_flips(3));
    poison_expected[dirty_line] = 1;
    scrub_on();
    wait_report(ERR_UNCORRECTABLE, ERR_STORE_MRAM_DATA, dirty_line, "dirty line");
    wait_scrub_free(dirty_line);
    scrub_off();
    read_tag_row(14, row);
    expect_that(row_holds(row, dirty_line), "scrub: the dirty uncorrectable line was dropped");
    expect_that(row_poison(row, dirty_line), "scrub: the dirty uncorrectable line was not poisoned");
    reads_before = memory_reads(dirty_line);
    do_op(1, OP_LOAD, dirty_line);
    expect_that(last_poison[1], "scrub: a read of the poisoned line had no poison");
    expect_that(memory_reads(dirty_line) == reads_before,
                "scrub: the poisoned dirty line was read from memory");
    do_op(1, OP_EVICT, dirty_line);

    // clean and uncorrectable: dropped, and read again from memory
    mram_line(clean_line, 15, 0);
    flip_set_rows(15, random_flips(3));
    scrub_on();
    wait_report(ERR_UNCORRECTABLE, ERR_STORE_MRAM_DATA, clean_line, "clean line");
    wait_scrub_free(clean_line);
    scrub_off();
    read_tag_row(15, row);
    expect_that(!row_holds(row, clean_line), "scrub: the clean uncorrectable line was kept");
    reads_before = memory_reads(clean_line);
    do_op(1, OP_LOAD, clean_line);
    expect_that(!last_poison[1], "scrub: the dropped clean line came back poisoned");
    expect_that(memory_reads(clean_line) == reads_before + 1,
                "scrub: the dropped clean line was not read from memory");
    do_op(1, OP_EVICT, clean_line);

    // a demand write waits for the scrub that holds its line
    mram_line(written, 12, 0);
    flip_set_rows(12, random_flips(1));
    scrub_on();
    while (!scrub_holds(written)) tick();
    push_kind(2, OP_STORE, written);
    fork
      begin
        wait_scrub_free(written);
        scrub_freed = cycle;
      end
      begin
        wait_core(2);
        store_done = cycle;
      end
    join
    scrub_off();
    expect_that(store_done > scrub_freed, "scrub: a store to the line finished inside the scrub");
    expect_that(reported(ERR_CORRECTED, ERR_STORE_MRAM_DATA, written),
                "scrub: the corrected line was not reported");
    evict_all();
    read_back('{written, dirty_line, clean_line});
  endtask
