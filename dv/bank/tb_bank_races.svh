// Races between a pass that holds an older copy of a line and a pass that changes the line, included inside tb_bank.

  // FILTER VIEW OF ONE LINE
  // Taken from the P3 view of every pass of the line's filter set.
  line_t filter_line;
  bit filter_watch = 0;
  int filter_way = -1;
  int filter_valid_count = 0;

  always @(posedge clk) begin
    if (rst_n && filter_watch && dut.p3.pass.valid
        && dut.p3.pass.line[2+:SET_W-2] == filter_line[2+:SET_W-2]) begin
      filter_way = -1;
      filter_valid_count = 0;
      for (int w = 0; w < SF_WAYS; w++) begin
        if (dut.u_pipe.u_snoopf.entry_valid[w]) begin
          filter_valid_count++;
          if (dut.u_pipe.u_snoopf.entry_tag[w] == filter_line[LINE_ADDR_W-1:SET_W]) filter_way = w;
        end
      end
    end
  end

  function automatic int filter_victim_start();
    return int'(dut.u_pipe.u_snoopf.victim_start);
  endfunction

  // Single passes on a line of another filter set, until the filter's victim pointer names
  // the watched line's way. The bank must be quiet, so that no other pass moves the pointer.
  task automatic aim_filter_victim(input int core, input line_t spare, input string name);
    /*verilator no_inline_task*/
    int steps = 0;
    while (filter_victim_start() != filter_way) begin
      if (steps == 4 * SF_WAYS)
        fail($sformatf("%s: the filter victim pointer never reached way %0d", name, filter_way));
      do_op(core, state_of(core, spare) == ST_I ? OP_LOAD : OP_EVICT, spare);
      tick(4);
      steps++;
    end
  endtask

  // SCRUB AGAINST A BACK-INVALIDATION
  // The scrub reads X from MRAM with a corrected error while the macro is held busy, so its
  // read waits in the controller. A miss in X's full filter set then takes X's entry, core 0
  // answers the back-invalidation with its dirty copy, and that data is written into X's way.
  // The scrub's read returns the older row, and the scrub must not write it over the answer.
  task automatic test_race_scrub_backinv();
    /*verilator no_inline_task*/
    localparam string Name = "race_scrub_backinv";
    int unsigned set = 1;
    line_t x = make_line(set, 4001);
    line_t y = make_line(set + 12, 4020);
    line_t spare = make_line(set + 1, 4030);
    line_t others[$];
    line_t every[$];
    data_t answer;
    longint unsigned start;
    send_percent = 100;
    msg_ready_percent = 100;

    // X in MRAM, then held in M by core 0
    mram_line(x, set, 0);
    do_op(0, OP_STORE, x);
    expect_that(state_of(0, x) == ST_M, $sformatf("%s: core 0 does not hold %h in M", Name, x));

    // seven more lines of X's filter set, held by the other cores
    for (int i = 0; i < SF_WAYS - 1; i++) begin
      others.push_back(make_line(set + 4 * (1 + i % 3), 4010 + i));
      do_op(1 + i % 3, OP_LOAD, others[i]);
    end
    do_op(3, OP_LOAD, spare);
    tick(600);

    // scrub read of X, held in the controller
    filter_line = x;
    filter_watch = 1;
    flip_set_rows(set, random_flips(1));
    bt_mram_inject_pkg::force_busy(mram_macro(set), 100_000);
    scrub_on();
    start = cycle;
    while (!scrub_holds(x)) begin
      if (cycle - start > 20000) fail($sformatf("%s: the scrub never read %h", Name, x));
      tick();
    end
    cfg.scrub_en = 1'b0;
    tick(40);
    expect_that(filter_way >= 0 && filter_valid_count == SF_WAYS, $sformatf(
                "%s: the filter set of %h is not full (%0d entries, way %0d)", Name, x,
                filter_valid_count, filter_way));

    // a miss whose filter victim is X's entry
    aim_filter_victim(3, spare, Name);
    snoops_to.delete();
    push_kind(1, OP_LOAD, y);
    start = cycle;
    while (!(snoops_to.exists(key(0, x)) && answer_queue[0].size() == 0)) begin
      if (cycle - start > 2000) fail($sformatf("%s: no back-invalidation of %h", Name, x));
      tick();
    end
    answer = golden_line(x);
    tick(20);
    expect_that(scrub_holds(x), $sformatf(
                "%s: the scrub of %h ended before the back-invalidation answer", Name, x));
    expect_that(state_of(0, x) == ST_I, $sformatf("%s: core 0 still holds %h", Name, x));

    // the scrub read returns and the scrub completes
    bt_mram_inject_pkg::busy_cycles[mram_macro(set)] = 0;
    wait_scrub_free(x);
    wait_report(ERR_CORRECTED, ERR_STORE_MRAM_DATA, x, "scrub read");
    wait_all();
    tick(600);
    filter_watch = 0;

    // the answer is the line's value, in the L2 and in memory
    do_op(2, OP_LOAD, x);
    expect_that(golden_line(x) == answer, $sformatf("%s: the golden value of %h moved", Name, x));
    do_op(2, OP_CLEAN_SHARED, x);
    every = others;
    every.push_back(x);
    every.push_back(y);
    every.push_back(spare);
    evict_all();
    read_back(every);
  endtask
