  // WAKE-UP BY A MIGRATION RELEASE
  // Core 3 may fill SRAM way 1 only, and a swap names that way as its partner. A request of core
  // 3 that allocates in SRAM finds no victim and waits in the replay buffer with no MSHR busy,
  // so the end of the swap is the only release that can wake it. The write-queue threshold
  // drops to 0 when the swap is taken, which holds the commit for BACKOFF_LIMIT cycles and then
  // ends the swap without a migration.
  localparam int WAKE_BOUND = 300;  // cycles from the engine going idle to the response

  line_t wake_line = '0;
  bit    wake_armed = 0;
  bit    wake_slept = 0;  // the watched request entered the replay buffer during the swap

  always @(posedge clk) begin
    if (rst_n && wake_armed && dut.p4.pass.valid && dut.p4.pass.source == bt_bank_pkg::SOURCE_CORE
        && dut.p4.pass.line == wake_line && dut.q_wait && !dut.u_pipe.u_migrate.mig_if.idle) begin
      wake_slept = 1;
    end
  end

  function automatic bit mshrs_idle();
    for (int m = 0; m < MSHRS; m++) if (dut.mshr[m].valid) return 0;
    return 1;
  endfunction

  task automatic wake_after_swap(input bit writeback, input int unsigned set);
    /*verilator no_inline_task*/
    string what = writeback ? "wake_writeback" : "wake_read_unique";
    string opcode = writeback ? "WriteBack" : "ReadUnique";
    line_t partner = make_line(set, 3801);
    line_t hot = make_line(set, 3802);
    line_t target = make_line(set, 3803);
    line_t every[$];
    longint unsigned idle_cycle;
    send_percent = 100;
    cfg.migrate_threshold = 2'd1;
    cfg.sram_way_mask[0] = SRAM_WAYS'(4'b0010);
    cfg.sram_way_mask[3] = SRAM_WAYS'(4'b0010);

    // Core 3 keeps the target in M, and the partner evicts it from way 1.
    if (writeback) do_op(3, OP_STORE, target);
    do_op(3, OP_STORE, partner);
    do_op(3, OP_EVICT, partner);
    expect_that(!writeback || state_of(3, target) == ST_M,
                $sformatf("%s: core 3 does not hold %h in M", what, target));

    // one write hit of the hot line in MRAM asks for the swap
    do_op(0, OP_LOAD, hot);
    do_op(0, OP_STORE, hot);
    swap_threshold_armed = 1;
    do_op(0, OP_EVICT, hot);
    wait_migrate_busy(what);
    expect_that(last_swap_sram_way == 1,
                $sformatf("%s: the swap names SRAM way %0d, not way 1", what, last_swap_sram_way));
    expect_that(mshrs_idle(), $sformatf("%s: an MSHR is busy when the request is sent", what));

    wake_line = target;
    wake_slept = 0;
    wake_armed = 1;
    push_kind(3, writeback ? OP_EVICT : OP_STORE, target);
    wait_migrate_idle();
    idle_cycle = migrate_idle_cycle;
    while (pending.exists(key(3, target))) begin
      if (cycle - idle_cycle > WAKE_BOUND)
        fail($sformatf("%s: %s of %h not answered %0d cycles after the swap ended", what, opcode,
                       target, WAKE_BOUND));
      tick();
    end
    wake_armed = 0;
    $display("%s: swap ended at cycle %0d, %h answered at cycle %0d", what, idle_cycle, target,
             cycle);
    expect_that(wake_slept, $sformatf(
                "%s: the request for %h did not wait in the replay buffer during the swap", what,
                target));
    wait_core(3);

    cfg.wq_threshold = 5'd12;
    cfg.migrate_threshold = 2'd3;
    cfg.sram_way_mask = '1;
    evict_all();
    every = '{partner, hot, target};
    read_back(every);
    evict_all();
  endtask

  task automatic test_wake_writeback();
    /*verilator no_inline_task*/
    wake_after_swap(1, 9);
  endtask

  task automatic test_wake_read_unique();
    /*verilator no_inline_task*/
    wake_after_swap(0, 11);
  endtask
