// COUNTERS ACROSS A RESTORE
// The restore writes the MRAM tag rows of every restored set through the bank pipelines before
// l2_ready rises. Like the initialization walk, those passes must not reach counters 14 and 15,
// so the counters must equal the event model, which counts from l2_ready, both at l2_ready and
// after traffic.
task automatic test_power_counters();
  /*verilator no_inline_task*/
  int sets[$];
  int cycles;
  int ops;
  line_t lines[$];
  if (!$value$plusargs("OPS=%d", ops)) ops = 300;
  build_pool(SETS_PER_BANK <= 64, 192);
  random_traffic(ops);
  all_sets(sets, SETS_PER_BANK <= 64 ? 2 : SETS_PER_BANK / 16);
  flush_cores();
  power_lines.delete();
  populate(sets, 64'h700);
  flush_cores();
  wait_quiet();
  compare_counters("before the power-down");

  // checkpoint, power cut and restore
  power_down_accept("counters across a restore", cycles);
  power_cycle(1);
  wait_ready();
  $display("%s: l2_ready %0d cycles after the wake", test_name, cycle - reset_release_cycle);
  expect_restored(1, "wake for the counter check");
  soft_check(event_model[14] == 0 && event_model[15] == 0, $sformatf(
             "the event model counted %0d tag accesses and %0d pJ before any traffic",
             event_model[14], event_model[15]));
  compare_counters("at l2_ready after a restore");

  // restored lines read back, then traffic
  read_lines(power_lines);
  wait_quiet();
  compare_counters("after the restored lines were read");
  random_traffic(ops);
  foreach (touched[line]) lines.push_back(line);
  read_lines(lines);
  end_check();
  wait_quiet();
  compare_counters("after traffic following the restore");
endtask
