// GATE WAKE
// With clock gating on and traffic to bank 0 only, the other banks have only two wake sources:
// the decision updates of the predictor, which go to every bank, and their own scrub interval
// once scrub_en is set. Their clocks must stop GATE_IDLE cycles after gating is enabled, and
// each later run of a clock must be one of those wakes.
localparam int GATE_WAKE_IDLE = 6;
localparam int GATE_WAKE_SLACK = 8;  // cycles for a CTRL write or a decision update to act
localparam int GATE_WAKE_SETTLE = 500;  // bound for a woken bank to stop after its response
localparam int GATE_WAKE_INTERVAL = 600;

// Clock activity of every bank over one watch
longint gate_ran[NUM_BANKS];  // cycles with a bank clock edge
int gate_episodes[NUM_BANKS];  // runs of consecutive cycles with an edge
longint gate_last_edge[NUM_BANKS];  // -1 while the clock has not run
longint gate_changes;  // decision changes in the watch
longint gate_changes_start;
bit gate_watching = 0;

// Every decision change of a reference predictor is a decision update to every bank. The
// predictor monitor keeps its own copy of the model, so this one only counts the changes.
bt_ref_place_pkg::bt_ref_place gate_place_model;
longint gate_decision_changes = 0;

initial gate_place_model = new();

always @(posedge clk) begin
  if (!rst_n) gate_place_model.reset();
  else begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (place_valid[b] && place_ready[b]) begin
        place_decision_t earlier;
        int index;
        index   = int'(place_event[b].sig_index);
        earlier = gate_place_model.decision(index);
        gate_place_model.apply(place_event[b], place_cfg);
        if (gate_place_model.decision(index) != earlier) gate_decision_changes++;
      end
    end
  end
end

task automatic gate_watch_loop();
  /*verilator no_inline_task*/
  longint previous[NUM_BANKS];
  bit running[NUM_BANKS];
  foreach (previous[b]) begin
    previous[b] = bank_clock_edges[b];
    running[b]  = 0;
  end
  while (gate_watching) begin
    tick();
    foreach (previous[b]) begin
      bit seen;
      seen = bank_clock_edges[b] != previous[b];
      previous[b] = bank_clock_edges[b];
      if (seen) begin
        gate_ran[b]++;
        gate_last_edge[b] = cycle;
        if (!running[b]) gate_episodes[b]++;
      end
      running[b] = seen;
    end
  end
endtask

task automatic gate_watch_start();
  /*verilator no_inline_task*/
  foreach (gate_ran[b]) begin
    gate_ran[b] = 0;
    gate_episodes[b] = 0;
    gate_last_edge[b] = -1;
  end
  gate_changes_start = gate_decision_changes;
  gate_watching = 1;
  fork
    gate_watch_loop();
  join_none
endtask

// The loop takes its last sample at the next clock edge, so wait for it to end.
task automatic gate_watch_stop();
  /*verilator no_inline_task*/
  gate_watching = 0;
  tick(2);
  gate_changes = gate_decision_changes - gate_changes_start;
endtask

// A bank without traffic may start its clock once per wake and, for a decision update, keep it
// running for GATE_IDLE cycles and the slack.
function automatic void check_woken_only(input string what, input int bank, input longint wakes,
                                         input bit updates_only);
  /*verilator no_inline_task*/
  soft_check(gate_episodes[bank] <= wakes, $sformatf(
             "%s: bank %0d clock started %0d times, with %0d wake sources",
             what,
             bank,
             gate_episodes[bank],
             wakes
             ));
  if (updates_only) begin
    soft_check(gate_ran[bank] <= wakes * (GATE_WAKE_IDLE + GATE_WAKE_SLACK), $sformatf(
               "%s: bank %0d clock ran %0d cycles for %0d decision updates",
               what,
               bank,
               gate_ran[bank],
               wakes
               ));
  end
endfunction

task automatic test_gate_wake();
  /*verilator no_inline_task*/
  line_t   x;
  result_t r;
  longint gated_at, responded, window_start, window;
  int ops;
  bit error;
  if (!$value$plusargs("OPS=%d", ops)) ops = 300;

  pool.delete();
  for (int set = 0; set < 4; set++) begin
    for (int tag = 1; tag <= 6; tag++) pool.push_back(make_line(0, set, 64'h9000 + 64'(tag)));
  end
  apb_write(STRESS_GATE_IDLE_ADDR, 32'(GATE_WAKE_IDLE), error);
  apb_write(SCRUB_INTERVAL_ADDR, 32'(GATE_WAKE_INTERVAL), error);
  wait_quiet();

  // every idle bank stops once gating is enabled
  gate_watch_start();
  apb_write(CTRL_ADDR, STRESS_CTRL_GATING, error);
  gated_at = cycle;
  tick(300);
  gate_watch_stop();
  for (int b = 0; b < NUM_BANKS; b++) begin
    $display("GATE_WAKE enable: bank %0d clock last ran at cycle %0d, gating enabled at %0d", b,
             gate_last_edge[b], gated_at);
    soft_check(gate_last_edge[b] <= gated_at + GATE_WAKE_IDLE + GATE_WAKE_SLACK, $sformatf(
               "idle bank %0d clock ran at cycle %0d, more than GATE_IDLE %0d cycles after gating was enabled at %0d",
               b,
               gate_last_edge[b],
               GATE_WAKE_IDLE,
               gated_at
               ));
  end

  // traffic to bank 0 only, without scrub
  gate_watch_start();
  random_traffic(ops);
  end_check();
  gate_watch_stop();
  for (int b = 0; b < NUM_BANKS; b++) begin
    $display(
        "GATE_WAKE bank 0 traffic: bank %0d clock ran %0d cycles in %0d runs, %0d decision changes",
        b, gate_ran[b], gate_episodes[b], gate_changes);
  end
  soft_check(gate_ran[0] > 0, "bank 0 clock never ran under its own traffic");
  for (int b = 1; b < NUM_BANKS; b++) check_woken_only("traffic to bank 0", b, gate_changes, 1);

  // one request wakes its own bank and no other
  x = make_line(2, 1, 64'h9100);
  gate_watch_start();
  load(1, x, r);
  expect_result(r, RSP_DATA, GRANT_E, "load to a gated bank");
  responded = cycle;
  tick(2 * GATE_WAKE_SETTLE);
  gate_watch_stop();
  for (int b = 0; b < NUM_BANKS; b++) begin
    $display(
        "GATE_WAKE bank 2 load: bank %0d clock ran %0d cycles in %0d runs, last at cycle %0d, %0d decision changes",
        b, gate_ran[b], gate_episodes[b], gate_last_edge[b], gate_changes);
  end
  soft_check(gate_ran[2] > 0, "bank 2 clock did not run for a request to bank 2");
  soft_check(gate_last_edge[2] <= responded + GATE_WAKE_SETTLE, $sformatf(
             "bank 2 clock still ran at cycle %0d, %0d cycles after its response",
             gate_last_edge[2],
             gate_last_edge[2] - responded
             ));
  for (int b = 0; b < NUM_BANKS; b++) begin
    if (b != 2) check_woken_only("load to bank 2", b, gate_changes, 1);
  end
  evict(1, x, r);
  wait_quiet();

  // traffic to bank 0 with scrub on: one wake per interval expiry and per decision update
  apb_write(CTRL_ADDR, STRESS_CTRL_GATING | STRESS_CTRL_SCRUB, error);
  window_start = cycle;
  gate_watch_start();
  random_traffic(ops);
  while (cycle - window_start < 8 * GATE_WAKE_INTERVAL) tick();
  gate_watch_stop();
  window = cycle - window_start;
  for (int b = 1; b < NUM_BANKS; b++) begin
    longint highest;
    highest = window / GATE_WAKE_INTERVAL + 2 + gate_changes;
    $display("GATE_WAKE scrub: bank %0d clock ran %0d of %0d cycles in %0d runs (at most %0d)", b,
             gate_ran[b], window, gate_episodes[b], highest);
    check_woken_only($sformatf("scrub every %0d cycles", GATE_WAKE_INTERVAL), b, highest, 0);
    soft_check(
        gate_ran[b] * 2 <= window, $sformatf(
        "bank %0d clock ran %0d of %0d cycles with only scrub reads to do", b, gate_ran[b], window
        ));
  end

  apb_write(CTRL_ADDR, 32'h0, error);
  wait_quiet();
  end_check();
endtask
