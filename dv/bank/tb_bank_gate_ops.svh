// MAINTENANCE ON A GATED CLOCK
// Set/way operations over dirty lines run while the bank clock gate closes after 0 to 3 idle
// cycles (below 2 acts as 2). The write responses are held back until every operation has
// committed, so that the last response releases the dirty line's operation and the ones
// queued behind it while nothing else keeps the clock running. Every operation must get
// exactly one op_done, counted on the ungated clock, and the operation queue must drain.
int unsigned gated_op_dones = 0;
int unsigned gated_stops = 0;

always @(posedge clk) begin
  if (rst_n && maint_if.op_done) gated_op_dones++;
  if (rst_n && !gate_open) gated_stops++;
end

task automatic gated_ops_round(input int unsigned idle, input int unsigned set,
                               input int unsigned dirty, input int unsigned trailing,
                               input maint_op_e op, input bit held, inout line_t lines[$]);
  /*verilator no_inline_task*/
  string what;
  line_t dirty_lines[$];
  int unsigned ways;
  int unsigned accepted;
  int unsigned dones_before;
  int unsigned stops_before;
  longint unsigned start;

  what = $sformatf(
      "maint_gated: idle %0d, set %0d, %0d dirty lines, %0d ways after them, %s%s",
      idle,
      set,
      dirty,
      trailing,
      op.name(),
      held ? ", responses held" : ""
  );
  for (int i = 0; i < int'(dirty); i++) begin
    dirty_lines.push_back(make_line(set, 2601 + i));
    dirty_in_l2(i % NUM_CORES, dirty_lines[i]);
    lines.push_back(dirty_lines[i]);
  end

  // the bank stops while nothing is offered
  gate_idle = 16'(idle);
  gate_on = 1'b1;
  stops_before = gated_stops;
  tick(40);
  expect_that(gated_stops > stops_before, $sformatf("%s: the bank clock never stopped", what));

  if (held) begin
    tb_bank_pkg::done_latency_min = 400;
    tb_bank_pkg::done_latency_max = 400;
  end
  dones_before = gated_op_dones;
  accepted = 0;
  ways = SRAM_WAYS + trailing;
  for (int way = 0; way < int'(ways); way++) begin
    maint_if.op = op;
    maint_if.set = SET_W'(set);
    maint_if.way = WAY_W'(way);
    maint_if.op_valid = 1'b1;
    start = cycle;
    do begin
      @(posedge clk);
      if (cycle - start > 5000) fail($sformatf("%s: way %0d never accepted", what, way));
    end while (!maint_if.op_ready);
    accepted++;
    #1;
  end
  maint_if.op_valid = 1'b0;
  tb_bank_pkg::done_latency_min = 4;
  tb_bank_pkg::done_latency_max = 40;

  start = cycle;
  while (gated_op_dones - dones_before < accepted) begin
    tick();
    if (cycle - start > 5000)
      fail(
          $sformatf(
          "%s: %0d op_done pulses for %0d operations", what, gated_op_dones - dones_before, accepted
          ));
  end
  tick(200);
  expect_that(
      gated_op_dones - dones_before == accepted, $sformatf(
      "%s: %0d op_done pulses for %0d operations", what, gated_op_dones - dones_before, accepted));
  expect_that(dut.u_activity.u_power.op_count == '0, $sformatf(
              "%s: %0d operations left in the queue", what, dut.u_activity.u_power.op_count));
  expect_that(!gate_open && !maint_if.op_done, $sformatf(
              "%s: the idle bank did not stop with op_done low", what));
  foreach (dirty_lines[i])
    expect_that(memory_line(dirty_lines[i]) == golden_line(dirty_lines[i]), $sformatf(
                "%s: line %h stale in memory after its operation", what, dirty_lines[i]));
endtask

task automatic test_maint_gated();
  /*verilator no_inline_task*/
  line_t lines[$];
  int unsigned rounds = 0;
  send_percent = 100;
  for (int unsigned idle = 0; idle <= 3; idle++) begin
    for (int unsigned round = 0; round < 4; round++) begin
      gated_ops_round(idle, idle * 4 + round, round + 1, 2 + (idle + round) % 3,
                      round % 2 == 0 ? MAINT_CLEAN_INV_SET_WAY : MAINT_CLEAN_SET_WAY, round != 3,
                      lines);
      rounds++;
    end
  end
  $display("maint_gated: %0d rounds, %0d op_done pulses, bank clock stopped in %0d cycles", rounds,
           gated_op_dones, gated_stops);
  read_back(lines);
  gate_on = 1'b0;
  tick(20);
endtask
