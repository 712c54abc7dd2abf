// Lines and ways held by a miss or a demotion while a second request wants them, included inside tb_bank.

  // MEMORY READ AND FILL CYCLES
  line_t           hold_entry_line[16];
  longint unsigned hold_read_cycle[line_t];
  longint unsigned hold_fill_cycle[line_t];
  longint unsigned hold_commit_cycle = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (mem_if.rd_valid && mem_if.rd_ready) begin
        hold_entry_line[int'(mem_if.rd_entry)] = mem_if.rd_line;
        hold_read_cycle[mem_if.rd_line] = cycle;
      end
      if (mem_if.fill_valid) hold_fill_cycle[hold_entry_line[int'(mem_if.fill_entry)]] = cycle;
      if (events.migration) hold_commit_cycle = cycle;
    end
  end

  task automatic wait_read_taken(input line_t line, input string what);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    while (!hold_read_cycle.exists(line)) begin
      if (cycle - start > 2000) fail($sformatf("%s: no memory read of %h", what, line));
      tick();
    end
  endtask

  // RESERVED WAY
  // Core 1 may fill one way only, so its second miss in the set must wait until the first fill
  // has taken that way. Later reads get a shorter latency, which would bring the second fill in
  // just before the first fill's write if the second miss took the reserved way as well.
  task automatic reserved_way(input bit sram, input int unsigned set);
    /*verilator no_inline_task*/
    string what = sram ? "reserved_way_sram" : "reserved_way_mram";
    line_t first = make_line(set, 3701);
    line_t second = make_line(set, 3702);
    send_percent = 100;
    tb_bank_pkg::rd_ready_percent = 100;
    cfg.sram_way_mask[1] = sram ? SRAM_WAYS'(1) : '0;
    cfg.mram_way_mask[1] = sram ? '0 : MRAM_WAYS'(1);
    tb_bank_pkg::fill_latency_min = 60;
    tb_bank_pkg::fill_latency_max = 60;
    push_kind(1, OP_LOAD, first);
    push_kind(1, OP_LOAD, second);
    wait_read_taken(first, what);
    tb_bank_pkg::fill_latency_min = 54;
    tb_bank_pkg::fill_latency_max = 54;
    wait_core(1);
    tb_bank_pkg::fill_latency_min = 20;
    tb_bank_pkg::fill_latency_max = 60;
    tb_bank_pkg::rd_ready_percent = 80;
    cfg.sram_way_mask[1] = '1;
    cfg.mram_way_mask[1] = '1;

    expect_that(hold_fill_cycle.exists(first) && hold_read_cycle.exists(second)
                && hold_read_cycle[second] > hold_fill_cycle[first],
                $sformatf("%s: the miss of %h read memory before the fill of %h took the way",
                          what, second, first));
    $display("%s: fill of %h at cycle %0d, read of %h at cycle %0d", what, first,
             hold_fill_cycle[first], second, hold_read_cycle[second]);

    // the second fill replaced the first in the one usable way
    evict_all();
    mark_events();
    do_op(2, OP_LOAD, second);
    expect_that(events_since(sram ? EV_READ_HIT_SRAM : EV_READ_HIT_MRAM) == 1,
                $sformatf("%s: %h is not a read hit in %s", what, second, sram ? "SRAM" : "MRAM"));
    mark_events();
    do_op(2, OP_LOAD, first);
    expect_that(events_since(EV_DEMAND_MISS) == 1,
                $sformatf("%s: %h is still in the L2 after its way was refilled", what, first));
    evict_all();
  endtask

  task automatic test_reserved_way_sram();
    /*verilator no_inline_task*/
    reserved_way(1, 6);
  endtask

  task automatic test_reserved_way_mram();
    /*verilator no_inline_task*/
    reserved_way(0, 7);
  endtask

  // READ OF A POISONED LINE IN A DEMOTION
  // The four dirty SRAM lines of a set get a double-bit error, so the demoted victim goes to its
  // buffer poisoned. Its buffer copy carries no poison, so a ReadShared of it must wait for the
  // commit, which a threshold of 0 holds back, and then be answered from MRAM with poison.
  line_t poison_demote_line;
  bit    poison_demote_seen = 0;
  bit    poison_demote_armed = 0;

  always @(posedge clk) begin
    if (rst_n && poison_demote_armed && dut.u_pipe.u_migrate.mig_if.req_valid
        && dut.u_pipe.u_migrate.mig_if.req_ready && dut.u_pipe.u_migrate.mig_if.req_demote) begin
      poison_demote_line = line_of(
          {dut.u_pipe.u_migrate.mig_if.req_cold_tag, dut.u_pipe.u_migrate.mig_if.req_set},
          BANK_W'(BANK));
      poison_demote_seen = 1;
      poison_demote_armed = 0;
    end
  end

  task automatic test_poison_demote_read();
    /*verilator no_inline_task*/
    int unsigned set = 10;
    line_t live[$];
    line_t newcomer = make_line(set, 3720);
    line_t line;
    longint unsigned asked;
    longint unsigned answered;
    bit found = 0;
    send_percent = 100;
    fill_sram(1, set, 3710, live);
    p5_flip_set(set);
    foreach (live[i]) poison_expected[live[i]] = 1;

    poison_demote_armed = 1;
    give_up_armed = 1;
    do_op(2, OP_STORE, newcomer);
    wait_migrate_busy("poison_demote_read");
    expect_that(poison_demote_seen, "poison_demote_read: no demotion was asked for");
    line = poison_demote_line;
    foreach (live[i]) if (live[i] == line) found = 1;
    expect_that(found, $sformatf("poison_demote_read: demoted line %h is not a live line", line));

    // the read waits while the commit is held
    mark_events();
    asked = cycle;
    push_kind(3, OP_LOAD, line);
    tick(150);
    expect_that(!dut.u_pipe.u_migrate.mig_if.idle,
                "poison_demote_read: the demotion ended while the commit was held");
    expect_that(pending.exists(key(3, line)), $sformatf(
                "poison_demote_read: ReadShared of %h was answered before the demotion committed",
                line));
    expect_that(events_since(EV_READ_HIT_SRAM) == 0,
                $sformatf("poison_demote_read: ReadShared of %h was served from the buffer", line));

    // the commit lets it go, and MRAM answers with poison
    give_up_armed = 0;
    cfg.wq_threshold = 5'd12;
    wait_core(3);
    answered = last_sent[3] + last_latency[3];
    wait_migrate_idle();
    $display("poison_demote_read: ReadShared of %h sent at cycle %0d, commit at %0d, answer at %0d, poison %0d",
             line, asked, hold_commit_cycle, answered, last_poison[3]);
    expect_that(events_since(EV_MIGRATION) == 1,
                "poison_demote_read: the demotion did not commit");
    expect_that(answered > hold_commit_cycle, $sformatf(
                "poison_demote_read: ReadShared of %h was answered at cycle %0d, before the commit at %0d",
                line, answered, hold_commit_cycle));
    expect_that(last_poison[3] == poison_expected.exists(line),
                $sformatf("poison_demote_read: ReadShared of poisoned line %h was answered without poison",
                          line));
    expect_that(events_since(EV_READ_HIT_MRAM) == 1,
                $sformatf("poison_demote_read: ReadShared of %h was not an MRAM hit", line));

    evict_all();
    live.push_back(newcomer);
    read_back(live);
    evict_all();
  endtask
