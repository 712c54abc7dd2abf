  // SET/WAY MAINTENANCE UNDER CONTINUOUS TRAFFIC
  // The traffic of test_pwr_drain_busy, with a clean set/way maintenance operation on the line's
  // way in place of the drain step. The operation must reach its eighth refusal while the held
  // answer keeps core 2's store on the line, a new store must then wait behind it, and once the
  // answer is let go the operation must be accepted within one request time per core.
  int unsigned maint_bound_reached = 0;  // times the refusal count of a maintenance step reached eight
  logic maint_first_last = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_pipe.u_drain_maint.first.valid && !maint_first_last) maint_bound_reached++;
      maint_first_last = dut.u_pipe.u_drain_maint.first.valid;
    end
  end

  task automatic test_bound_maint();
    /*verilator no_inline_task*/
    int unsigned set = 6;
    line_t x = make_line(set, 1970);
    longint unsigned request_time;
    longint unsigned accepted;
    longint unsigned done;
    longint unsigned released = 0;
    int unsigned waiters_before;
    int unsigned rounds_before;
    int unsigned rounds_during;
    send_percent = 100;
    msg_ready_percent = 100;
    answer_delay_max = 20;
    cfg.sram_way_mask[0] = 4'b0001;
    do_op(0, OP_STORE, x);
    do_op(0, OP_EVICT, x);
    cfg.sram_way_mask[0] = '1;

    request_time = 64'(tb_bank_pkg::fill_latency_max) + 64'(answer_delay_max) + 64'd40;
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
        while (maint_bound_reached == 0 && cycle - wait_start < 64'(request_timeout / 2)) tick();
        if (maint_bound_reached != 0) push_kind(0, OP_LOAD, x);
        tick(DrainHold);
        answer_hold[1] = 1'b0;
        released = cycle;
      end
    join_none

    waiters_before = drain_waiters;
    rounds_before = drain_rounds[2] + drain_rounds[3];
    run_maint(MAINT_CLEAN_SET_WAY, set, 0, 0, accepted, done);
    rounds_during = drain_rounds[2] + drain_rounds[3] - rounds_before;
    $display("bound_maint: the refusal bound was reached %0d times, %0d requests waited behind the step",
             maint_bound_reached, drain_waiters - waiters_before);
    $display("bound_maint: accepted %0d cycles after the answer was let go (request time %0d), %0d stores meanwhile",
             accepted - released, request_time, rounds_during);
    expect_that(maint_bound_reached >= 1 && drain_waiters > waiters_before,
                "bound_maint: the operation never reached its eighth refusal with a request waiting behind it");
    expect_that(released != 0 && accepted > released
                && accepted - released <= 64'(NUM_CORES) * request_time,
                $sformatf("bound_maint: the operation was accepted at %0d, answer let go at %0d",
                          accepted, released));
    drain_traffic_on = 0;
    wait_all();
    answer_delay_max = 3;
    evict_all();
    read_back('{x});
  endtask
