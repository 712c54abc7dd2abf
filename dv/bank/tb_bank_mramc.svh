// MRAM write-queue order tests, included inside tb_bank.

  // SAME-ENTRY FORWARD AND MERGE
  // Counted at the controller's accept stage, where a forwarded read of a queued row and a
  // write into the same entry meet in one cycle.
  int unsigned mramc_forward_merges = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_mramc.line_forward && dut.u_mramc.wr_in_valid_q
        && dut.u_mramc.wr_hit[dut.u_mramc.rd_hit_entry]) begin
      mramc_forward_merges++;
    end
  end

  // DEMOTION OVER A QUEUED WRITEBACK
  // Every core may use MRAM way 7 alone. X is filled into way 7 by a read and written back
  // while its sub-array is held busy, so the WriteBack's line waits in the write queue. A store
  // to the set then demotes a reused SRAM line, whose commit takes way 7: in one P4 it reads X
  // for its eviction, forwarded from the queue entry, and writes the demoted line into that
  // entry. X must leave with its WriteBack data and the demoted line must read back as an MRAM
  // hit.
  task automatic test_mramc_demote_merge();
    /*verilator no_inline_task*/
    localparam string Name = "mramc_demote_merge";
    localparam logic [MRAM_WAYS-1:0] Way7 = MRAM_WAYS'(1) << (7 - SRAM_WAYS);
    int unsigned set = 6;
    line_t x = make_line(set, 4201);
    line_t newcomer = make_line(set, 4250);
    line_t live[$];
    line_t every[$];
    int unsigned requests_before;
    int unsigned merges_before;
    int unsigned x_writes_before;
    longint writes_before;
    send_percent = 100;
    msg_ready_percent = 100;
    foreach (cfg.mram_way_mask[core]) cfg.mram_way_mask[core] = Way7;

    // reused dirty lines in the SRAM ways of the set
    fill_sram(1, set, 4210, live);

    // X filled into way 7, then written back into the queue
    writes_before = bt_mram_inject_pkg::writes_done[mram_macro(set)];
    do_op(0, OP_LOAD, x);
    wait_mram_write(set, writes_before, $sformatf("the fill of %h", x));
    do_op(0, OP_STORE, x);
    bt_mram_inject_pkg::force_busy(mram_macro(set), 100_000);
    tick(4);
    do_op(0, OP_EVICT, x);
    tick(20);
    expect_that(dut.mram_if.occupancy == 1, $sformatf(
                "%s: %0d write-queue entries hold the WriteBack of %h", Name,
                dut.mram_if.occupancy, x));

    // the demotion takes way 7
    requests_before = demote_requests;
    merges_before = mramc_forward_merges;
    x_writes_before = writes_one(x);
    mark_events();
    do_op(2, OP_STORE, newcomer);
    wait_migrate_idle();
    tick(100);
    expect_that(demote_requests == requests_before + 1, $sformatf(
                "%s: %0d demotions asked for", Name, demote_requests - requests_before));
    expect_that(events_since(EV_MIGRATION) == 1, $sformatf(
                "%s: %0d migrations committed", Name, events_since(EV_MIGRATION)));
    expect_that(mramc_forward_merges == merges_before + 1, $sformatf(
                "%s: %0d forwarded reads met a merge of their entry", Name,
                mramc_forward_merges - merges_before));
    expect_that(writes_one(x) == x_writes_before + 1, $sformatf(
                "%s: %0d memory writes of %h", Name, writes_one(x) - x_writes_before, x));
    expect_that(memory_line(x) === golden_line(x), $sformatf(
                "%s: memory copy of %h is not its WriteBack data", Name, x));

    // the queue drains, and every line reads back
    bt_mram_inject_pkg::busy_cycles[mram_macro(set)] = 0;
    tick(200);
    mark_events();
    foreach (live[i]) do_op(3, OP_LOAD, live[i]);
    $display("%s: live lines read back with %0d SRAM hits, %0d MRAM hits, %0d misses", Name,
             events_since(EV_READ_HIT_SRAM), events_since(EV_READ_HIT_MRAM), events_since(
             EV_DEMAND_MISS));
    expect_that(events_since(EV_DEMAND_MISS) == 0 && events_since(EV_READ_HIT_MRAM) == 1,
                $sformatf("%s: the demoted line is not an MRAM hit", Name));
    foreach (cfg.mram_way_mask[core]) cfg.mram_way_mask[core] = '1;
    evict_all();
    every = live;
    every.push_back(newcomer);
    every.push_back(x);
    read_back(every);
    evict_all();
  endtask
