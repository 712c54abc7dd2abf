// RESETS IN THE FIRST CYCLE OF A REQUEST AND ONE-CYCLE RESETS
int reset_low_edges = 0;

always @(posedge clk) if (!rst_n) reset_low_edges++;

// A core whose request is still presented in the next cycle: valid now, and either not ready or
// not on its last beat, so the model keeps it up. Valids and readies are read at a falling edge,
// where the cycle has settled.
function automatic int presenting_core();
  /*verilator no_inline_task*/
  for (int c = 0; c < NUM_CORES; c++) begin
    if (core_req_valid[c] && (!core_req_ready[c] || !core_req_last[c])) return c;
  end
  return -1;
endfunction

// Called at a falling edge. rst_n goes low at the next rising edge and stays low for hold edges.
// The reference forgets the L2 and the cores, and a load waits at core 0 for the first cycle of
// l2_ready.
task automatic reset_from_here(input int hold, input string what, output int seq);
  /*verilator no_inline_task*/
  int waited;
  tick();
  rst_n <= 0;
  tick(hold);
  for (int c = 0; c < NUM_CORES; c++) cmd_q[c].delete();
  reset_all();
  eager_after_reset[0] = 1;
  seq = push_cmd(0, new_cmd(CMD_LOAD, fresh_line()));
  rst_n <= 1;
  waited = 0;
  do begin
    tick();
    waited++;
    if (waited > 8 * SETS_PER_BANK + 4000) fail($sformatf("%s: l2_ready did not rise", what));
  end while (!l2_ready);
  soft_check(core_req_valid[0] && core_req_ready[0], $sformatf(
             "%s: request presented in the first l2_ready cycle was not accepted (valid %0d)",
             what,
             core_req_valid[0]
             ));
  eager_after_reset[0] = 0;
endtask

task automatic expect_after_reset(input string what);
  /*verilator no_inline_task*/
  soft_check(!irq && sram_pair_pwr_en == '1, $sformatf(
             "%s: irq %0d sram_pair_pwr_en %b at l2_ready", what, irq, sram_pair_pwr_en));
  apb_expect(CTRL_ADDR, 0, {what, ": CTRL"});
  apb_expect(MAINT_CMD_ADDR, 0, {what, ": MAINT_CMD"});
  apb_expect(PAIR_GATE_ADDR, 0, {what, ": PAIR_GATE"});
  apb_expect(PAIR_STATUS_ADDR, 0, {what, ": PAIR_STATUS"});
  apb_expect(INT_STATUS_ADDR, 0, {what, ": INT_STATUS"});
  apb_expect(INT_ENABLE_ADDR, 0, {what, ": INT_ENABLE"});
  apb_expect(STATUS_ADDR, 1, {what, ": STATUS"});
endtask

// maint_done through a reserved operation, which ends at once, with its interrupt enabled
task automatic raise_maint_irq();
  /*verilator no_inline_task*/
  bit error;
  apb_write(INT_ENABLE_ADDR, 32'h1 << INT_MAINT_DONE, error);
  apb_write(MAINT_CMD_ADDR, 32'h8000_0005, error);
  tick(4);
  soft_check(irq, "irq low after a reserved maintenance operation with maint_done enabled");
endtask

task automatic test_reset_first_cycle();
  /*verilator no_inline_task*/
  int rounds;
  int seq;
  if (!$value$plusargs("ITERATIONS=%d", rounds)) rounds = 6;
  build_pool(SETS_PER_BANK <= 64, 192);
  for (int round = 0; round < rounds; round++) begin
    int requests_before, core, hold, waited;
    string what;
    bit busy;
    busy = (round % 2 == 1);
    hold = 2 + $urandom_range(6);
    what =
        $sformatf("round %0d (%s, rst_n low for %0d cycles)", round, busy ? "busy" : "idle", hold);
    requests_before = first_cycle_requests;

    // idle: every core's request first appears in the first cycle of the reset
    if (!busy) begin
      wait_idle();
      tick(100);
      @(negedge clk);
      for (int c = 0; c < NUM_CORES; c++) begin
        void'(push_cmd(c, new_cmd((c % 2 == 0) ? CMD_LOAD : CMD_STORE, fresh_line())));
      end
      core = 0;
    end else begin
      // busy: traffic, then the reset under a request that stays presented
      for (int i = 0; i < 400 + $urandom_range(1500); i++) begin
        for (int c = 0; c < NUM_CORES; c++)
        if (cmd_q[c].size() < 4) void'(push_cmd(c, random_cmd()));
        tick();
      end
      waited = 0;
      do begin
        @(negedge clk);
        for (int c = 0; c < NUM_CORES; c++)
        if (cmd_q[c].size() < 4) void'(push_cmd(c, random_cmd()));
        core = presenting_core();
        waited++;
        if (waited > 20_000) fail($sformatf("%s: no request stayed presented", what));
      end while (core < 0);
    end

    reset_from_here(hold, what, seq);
    soft_check(first_cycle_requests == requests_before + 1, $sformatf(
               "%s: no core request was presented in the first cycle of the reset", what));
    $display("%s: %s: reset with core %0d presenting, l2_ready after %0d cycles", test_name, what,
             core, cycle - reset_release_cycle);
    wait_idle();
    expect_result(results[0][seq], RSP_DATA, results[0][seq].grant, {what, ": first request"});
  end
  $display("%s: %0d first reset cycles checked, %0d with a core request, %0d with a snoop response",
           test_name, first_reset_cycles, first_cycle_requests, first_cycle_snoop_responses);
  random_traffic(300);
  end_check();
endtask

// One-cycle resets: at power-up (+RESET_CYCLES=1), idle with an interrupt pending, under
// traffic, and in the middle of a flush all with pair transitions, scrub and every interrupt
// enabled. Each is followed by a request in the first cycle of l2_ready.
task automatic test_reset_one_cycle();
  /*verilator no_inline_task*/
  logic [63:0] reading;
  longint unused;
  int seq;
  bit error;

  // power-up
  soft_check(reset_low_edges == 1, $sformatf(
             "power-up reset held for %0d edges, the test needs +RESET_CYCLES=1", reset_low_edges));
  expect_after_reset("one-cycle reset at power-up");
  for (int n = 0; n < EVENT_COUNTERS; n++) begin
    read_counter(n, reading, unused);
    soft_check(reading == 0, $sformatf("counter %0d reads %0d after power-up", n, reading));
  end
  build_pool(1, 96);
  random_traffic(200);
  end_check();

  for (int round = 0; round < 3; round++) begin
    string what;
    int edges_before;
    what = $sformatf("one-cycle reset %0d", round);
    case (round)
      0: begin
        wait_idle();
        raise_maint_irq();
      end
      1: begin
        raise_maint_irq();
        for (int i = 0; i < 300 + $urandom_range(600); i++) begin
          for (int c = 0; c < NUM_CORES; c++)
          if (cmd_q[c].size() < 4) void'(push_cmd(c, random_cmd()));
          tick();
        end
      end
      default: begin
        apb_write(INT_ENABLE_ADDR, 32'h7F, error);
        apb_write(CTRL_ADDR, 32'h4, error);
        apb_write(SCRUB_INTERVAL_ADDR, 32'd20, error);
        apb_write(PAIR_GATE_ADDR, 32'hA5, error);
        apb_write(MAINT_CMD_ADDR, 32'h8000_0008, error);
        for (int i = 0; i < 100 + $urandom_range(200); i++) begin
          for (int c = 0; c < NUM_CORES; c++)
          if (cmd_q[c].size() < 4) void'(push_cmd(c, random_cmd()));
          tick();
        end
      end
    endcase
    @(negedge clk);
    edges_before = reset_low_edges;
    reset_from_here(1, what, seq);
    soft_check(reset_low_edges == edges_before + 1, $sformatf(
               "%s: rst_n low at %0d edges", what, reset_low_edges - edges_before));
    expect_after_reset(what);
    wait_idle();
    expect_result(results[0][seq], RSP_DATA, results[0][seq].grant, {what, ": first request"});
    random_traffic(150);
  end
  end_check();
endtask
