// Tests of the patrol scrub and the error reports of tb_bank, included inside the module.

  // REPORT LOG
  err_report_t report_log[$];

  always @(posedge clk) if (rst_n && err_report.valid) report_log.push_back(err_report);

  function automatic bit reported(input err_type_e kind, input err_store_e store, input line_t line);
    /*verilator no_inline_task*/
    foreach (report_log[i])
      if (report_log[i].kind == kind && report_log[i].store == store && report_log[i].line == line)
        return 1;
    return 0;
  endfunction

  task automatic wait_report(input err_type_e kind, input err_store_e store, input line_t line,
                             input string what);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    while (!reported(kind, store, line)) begin
      if (cycle - start > 40000) fail($sformatf("scrub: no %s report for line %h (%s)", kind.name(),
                                                line, what));
      tick();
    end
  endtask

  function automatic bit scrub_holds(input line_t line);
    /*verilator no_inline_task*/
    for (int m = 0; m < MSHRS; m++)
      if (dut.mshr[m].valid && dut.mshr[m].scrub && dut.mshr[m].line == line) return 1;
    return 0;
  endfunction

  task automatic wait_scrub_free(input line_t line);
    /*verilator no_inline_task*/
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
    /*verilator no_inline_task*/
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
    /*verilator no_inline_task*/
    cfg.scrub_interval = 32'd20;
    cfg.scrub_en = 1'b1;
  endtask

  task automatic scrub_off();
    /*verilator no_inline_task*/
    cfg.scrub_en = 1'b0;
    tick(100);
  endtask

  // The scrub corrects one and two flipped bits and rewrites the line, so a later read finds
  // it clean.
  task automatic scrub_corrects(input int unsigned set, input int unsigned tag,
                                input int unsigned flips);
    /*verilator no_inline_task*/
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
    /*verilator no_inline_task*/
    line_t dirty_line = make_line(14, 1503);
    line_t clean_line = make_line(15, 1504);
    line_t written = make_line(12, 1505);
    line_t demand_line = make_line(9, 1506);
    line_t quiet_line = make_line(8, 1507);
    longint writes_before;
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

    // a corrected demand read has its line rewritten, with the patrol far away
    cfg.scrub_interval = 32'hFFFF_FFFF;
    cfg.scrub_en = 1'b1;
    mram_line(demand_line, 9, 0);
    flip_set_rows(9, random_flips(1));
    writes_before = bt_mram_inject_pkg::writes_done[mram_macro(9)];
    mark_events();
    do_op(1, OP_LOAD, demand_line);
    expect_that(events_since(EV_ECC_CORRECTED) >= 1, "scrub: the demand read found no error");
    wait_mram_write(9, writes_before, $sformatf("the rewrite of %h after its demand read", demand_line));
    mark_events();
    do_op(2, OP_LOAD, demand_line);
    expect_that(events_since(EV_ECC_CORRECTED) == 0,
                "scrub: the line of a corrected demand read was not rewritten");
    cfg.scrub_en = 1'b0;
    evict_all();

    // quiesce stops the patrol and lets the scrub in flight finish
    mram_line(quiet_line, 8, 0);
    scrub_on();
    while (!scrub_holds(quiet_line)) tick();
    pwr_if.quiesce_req = 1'b1;
    wait_scrub_free(quiet_line);
    while (!pwr_if.quiesced) tick();
    for (int i = 0; i < 200; i++) begin
      expect_that(!(dut.p0.pass.valid && dut.p0.pass.source == bt_bank_pkg::SOURCE_SCRUB),
                  "scrub: a scrub pass started during quiesce");
      expect_that(pwr_if.quiesced, "scrub: quiesced fell with quiesce_req held");
      tick();
    end
    pwr_if.quiesce_req = 1'b0;
    scrub_off();
    read_back('{written, dirty_line, clean_line, demand_line, quiet_line});
  endtask

  // SCRUB WITH THE BANK CLOCK GATED
  // The interval counts on the ungated clock and its expiry wakes the bank, so an idle bank
  // behind a closed gate is scrubbed at the programmed rate, one patrol pass per interval plus
  // the cycle that takes it, and its clock is stopped between the passes. An interval of 1 asks
  // for a pass in every free cycle, which keeps the clock running.
  int unsigned patrol_passes = 0;
  longint unsigned clock_cycles = 0;  // edges of the bank clock
  longint unsigned patrol_cycles[$];  // cycles of the patrol passes while recording
  bit patrol_recording = 0;
  int unsigned extra_wake_percent = 0;

  always @(posedge bank_clk) begin
    if (rst_n) begin
      clock_cycles++;
      if (dut.p4.pass.valid && dut.p4.pass.source == bt_bank_pkg::SOURCE_SCRUB) begin
        patrol_passes++;
        if (patrol_recording) patrol_cycles.push_back(cycle);
      end
    end
  end

  // The generator is only drawn from while pulses are asked for, so other tests keep their draws.
  always @(negedge clk) extra_wake = extra_wake_percent != 0 && chance(extra_wake_percent);

  // Patrol pass cycles from the set of scrub_en, with or without wake pulses that have no input
  // behind them. Such pulses run an idle bank's clock, as a wrong early wake of the ingress does.
  task automatic patrol_times(input int unsigned percent, input int unsigned window,
                             output longint unsigned times[$], output longint unsigned clocked);
    /*verilator no_inline_task*/
    longint unsigned start;
    longint unsigned clock_start;
    patrol_cycles.delete();
    extra_wake_percent = percent;
    tick(100);
    patrol_recording = 1;
    start = cycle;
    clock_start = clock_cycles;
    cfg.scrub_en = 1'b1;
    tick(window);
    cfg.scrub_en = 1'b0;
    patrol_recording = 0;
    extra_wake_percent = 0;
    clocked = clock_cycles - clock_start;
    times.delete();
    foreach (patrol_cycles[i]) times.push_back(patrol_cycles[i] - start);
    tick(100);
  endtask

  task automatic test_scrub_gated();
    /*verilator no_inline_task*/
    localparam int unsigned Window = 6000;
    int unsigned intervals[2] = '{150, 400};
    line_t lines[$];
    send_percent = 100;
    footprint_of('{0, 1, 2, 3}, 3, lines);
    foreach (lines[i]) do_op(i % NUM_CORES, OP_LOAD, lines[i]);
    evict_all();
    tick(20);

    foreach (intervals[n]) begin
      int unsigned passes;
      longint unsigned clocked;
      int unsigned least;
      int unsigned most;
      cfg.scrub_interval = intervals[n];
      cfg.scrub_en = 1'b1;
      gate_on = 1'b1;
      tick(2 * intervals[n]);
      passes  = patrol_passes;
      clocked = clock_cycles;
      tick(Window);
      passes  = patrol_passes - passes;
      clocked = clock_cycles - clocked;
      // one pass per interval plus the take, and one more or less at the ends of the window
      least = Window / (intervals[n] + 2) - 1;
      most  = Window / intervals[n] + 1;
      $display("scrub_gated: interval %0d, %0d patrol passes in %0d cycles (expected %0d to %0d), bank clock ran %0d cycles",
               intervals[n], passes, Window, least, most, clocked);
      expect_that(passes >= least && passes <= most, $sformatf(
                  "scrub_gated: interval %0d gave %0d patrol passes in %0d cycles", intervals[n],
                  passes, Window));
      expect_that(clocked < Window / 2, $sformatf(
                  "scrub_gated: interval %0d, the bank clock ran %0d of %0d cycles", intervals[n],
                  clocked, Window));
      cfg.scrub_en = 1'b0;
      tick(100);
    end

    // wake pulses without input run the clock but move no patrol pass
    begin
      longint unsigned quiet_times[$];
      longint unsigned woken_times[$];
      longint unsigned quiet_clocked;
      longint unsigned woken_clocked;
      cfg.scrub_interval = 32'd150;
      patrol_times(0, 3000, quiet_times, quiet_clocked);
      patrol_times(20, 3000, woken_times, woken_clocked);
      $display("scrub_gated: %0d patrol passes with the clock running %0d cycles, %0d passes with wake pulses and %0d cycles",
               quiet_times.size(), quiet_clocked, woken_times.size(), woken_clocked);
      expect_that(woken_clocked > quiet_clocked + 100,
                  "scrub_gated: the wake pulses did not run the bank clock");
      expect_that(quiet_times.size() >= 10 && quiet_times.size() == woken_times.size(), $sformatf(
                  "scrub_gated: %0d patrol passes without wake pulses and %0d with them",
                  quiet_times.size(), woken_times.size()));
      foreach (quiet_times[i]) begin
        if (i < woken_times.size() && quiet_times[i] != woken_times[i])
          fail($sformatf("scrub_gated: patrol pass %0d at cycle %0d without wake pulses, %0d with them",
                         i, quiet_times[i], woken_times[i]));
      end
    end

    // an interval of 1 keeps the clock running
    cfg.scrub_interval = 32'd1;
    cfg.scrub_en = 1'b1;
    tick(50);
    for (int i = 0; i < 1000; i++) begin
      expect_that(gate_open, "scrub_gated: the bank clock stopped with an interval of 1");
      tick();
    end
    cfg.scrub_en = 1'b0;
    gate_on = 1'b0;
    tick(100);
    read_back(lines);
  endtask
