// FLUSH ALL WITH BANK CLOCK GATING
// Bound on a flush all with the cores idle: every step of every bank at the 24-cycle MRAM
// read-hit latency, as if the banks took turns, and every dirty line's memory write one after
// another, at the memory model's latency plus eight cycles for AW, W and B. Gating adds no cycle
// to any latency, so the bound is the one without gating.
function automatic longint gate_flush_bound(input int dirty_lines);
  /*verilator no_inline_task*/
  return longint'(NUM_BANKS) * SETS_PER_BANK * NUM_WAYS * 24 +
      longint'(dirty_lines) * (u_mem.latency + 8);
endfunction

// Returns 0 when MAINT_CMD.start did not clear within the bound, so no later flush can start.
task automatic gate_flush_round(input int round, input int set_step, input longint tag_base,
                                output bit finished);
  /*verilator no_inline_task*/
  logic [31:0] earlier[PROBE_COUNTERS], later[PROBE_COUNTERS];
  logic [31:0] command, status;
  longint edges[NUM_BANKS];
  longint started, bound;
  int dirty[NUM_BANKS];
  int sets[$];
  int total, stale, window;
  bit error;
  string what;
  what = $sformatf("round %0d", round);

  // dirty SRAM and MRAM lines in every bank, then the cores idle
  power_lines.delete();
  all_sets(sets, set_step);
  populate(sets, tag_base);
  flush_cores();
  foreach (dirty[b]) dirty[b] = 0;
  foreach (power_lines[i]) begin
    if (memory_value(power_lines[i]) != current(power_lines[i])) begin
      dirty[bank_of_line(power_lines[i])]++;
    end
  end
  total = 0;
  foreach (dirty[b]) begin
    soft_check(dirty[b] > 0, $sformatf("%s: no dirty line in bank %0d", what, b));
    total += dirty[b];
  end

  // every bank clock stopped before the flush
  wait_quiet();
  window = 200;
  foreach (edges[b]) edges[b] = bank_clock_edges[b];
  tick(window);
  foreach (edges[b]) begin
    edges[b] = bank_clock_edges[b] - edges[b];
    soft_check(
        edges[b] < window / 2, $sformatf(
        "%s: bank %0d clock ran %0d of %0d idle cycles before the flush", what, b, edges[b], window
        ));
  end

  // flush all
  apb_write(INT_STATUS_ADDR, 32'h7F, error);
  bound = gate_flush_bound(total);
  apb_write(MAINT_CMD_ADDR, 32'h8000_0008, error);
  started  = cycle;
  finished = 0;
  while (cycle - started <= bound) begin
    apb_read(MAINT_CMD_ADDR, command, error);
    if (!command[31]) begin
      finished = 1;
      break;
    end
  end
  $display(
      "%s: %s: %0d dirty lines (%0d %0d %0d %0d by bank), flush all %s after %0d cycles, bound %0d",
      test_name, what, total, dirty[0], dirty[1], dirty[2], dirty[3],
      finished ? "ended" : "still running", cycle - started, bound);
  soft_check(finished, $sformatf(
             "%s: MAINT_CMD.start still 1 %0d cycles after a flush all, bound %0d",
             what,
             cycle - started,
             bound
             ));
  apb_read(INT_STATUS_ADDR, status, error);
  soft_check(finished == status[INT_MAINT_DONE], $sformatf(
             "%s: INT_STATUS %h with MAINT_CMD.start %0d", what, status, !finished));

  // memory holds the latest value of every line
  stale = 0;
  foreach (power_lines[i]) begin
    if (memory_value(power_lines[i]) != current(power_lines[i])) begin
      stale++;
      if (stale <= 4) begin
        $display("%s: %s: line %h of bank %0d stale in memory", test_name, what, power_lines[i],
                 bank_of_line(power_lines[i]));
      end
    end
  end
  soft_check(stale == 0, $sformatf(
             "%s: %0d of %0d dirty lines not in memory after the flush", what, stale, total));
  if (!finished) return;

  // every line left the L2, so each read misses
  wait_quiet();
  read_counters_lo(earlier);
  read_lines(power_lines);
  wait_quiet();
  read_counters_lo(later);
  soft_check(later[4] - earlier[4] == 32'(power_lines.size()), $sformatf(
             "%s: %0d misses reading back %0d lines after the flush",
             what,
             later[4] - earlier[4],
             power_lines.size()
             ));
  flush_cores();
endtask

task automatic test_gate_flush();
  /*verilator no_inline_task*/
  longint gate_from;
  bit finished;
  enable_clock_gating();
  gate_from = cycle;
  foreach (bank_clock_edges[b]) bank_clock_edges[b] = 0;
  gate_flush_round(0, 1, 64'h3000, finished);
  if (finished) gate_flush_round(1, 3, 64'h3400, finished);
  else $display("%s: round 1 not run, the flush of round 0 never ended", test_name);
  if (!finished) return;
  end_check();
  report_clock_gating(gate_from);
endtask
