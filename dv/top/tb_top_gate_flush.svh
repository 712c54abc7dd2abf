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

line_t gate_flush_lines[$];

// Every SRAM and MRAM way of every set of the bank filled, so each bank's walk ends in a run of
// write-backs that wait for their responses together. With mixed set, every third MRAM line is
// dirty and the others clean, so clean steps queue behind each write-back. Core b fills bank b.
task automatic fill_bank(input int bank, input bit mixed, input longint tag_base);
  /*verilator no_inline_task*/
  for (int set = 0; set < SETS_PER_BANK; set++) begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      line_t x;
      x = make_line(bank, set, tag_base + NUM_WAYS * set + way);
      if (way < SRAM_WAYS) make_dirty_sram(bank, x);
      else if (mixed && way % 3 != 0) make_clean_mram(bank, x);
      else make_dirty_mram(bank, x);
      gate_flush_lines.push_back(x);
    end
  end
endtask

// A set step of 0 fills every way of every set, dirty, and -1 the mixed way. Any other step gives
// the sets it picks one dirty MRAM, one clean MRAM and one dirty SRAM line. Returns 0 when MAINT_CMD.start did not
// clear within the bound.
task automatic gate_flush_round(input int round, input int set_step, input int latency,
                                input longint tag_base, output bit finished);
  /*verilator no_inline_task*/
  logic [31:0] earlier[PROBE_COUNTERS], later[PROBE_COUNTERS];
  logic [31:0] command, status;
  longint edges[NUM_BANKS];
  longint started, bound;
  int dirty[NUM_BANKS];
  int sets[$];
  int total, stale, window;
  bit error;
  string what, outcome;
  what = $sformatf("round %0d (set step %0d, memory latency %0d)", round, set_step, latency);
  u_mem.latency = latency;

  // dirty SRAM and MRAM lines in every bank, then the cores idle
  gate_flush_lines.delete();
  if (set_step <= 0) begin
    fork
      fill_bank(0, set_step < 0, tag_base);
      fill_bank(1, set_step < 0, tag_base);
      fill_bank(2, set_step < 0, tag_base);
      fill_bank(3, set_step < 0, tag_base);
    join
  end else begin
    power_lines.delete();
    all_sets(sets, set_step);
    populate(sets, tag_base);
    gate_flush_lines = power_lines;
  end
  flush_cores();
  foreach (dirty[b]) dirty[b] = 0;
  foreach (gate_flush_lines[i]) begin
    if (memory_value(gate_flush_lines[i]) != current(gate_flush_lines[i])) begin
      dirty[bank_of_line(gate_flush_lines[i])]++;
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
  outcome = "ended";
  if (!finished) outcome = "still running";
  $display(
      "%s: %s: %0d dirty lines (%0d %0d %0d %0d by bank), flush all %s after %0d cycles, bound %0d",
      test_name, what, total, dirty[0], dirty[1], dirty[2], dirty[3], outcome, cycle - started,
      bound);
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
  foreach (gate_flush_lines[i]) begin
    if (memory_value(gate_flush_lines[i]) != current(gate_flush_lines[i])) begin
      stale++;
      if (stale <= 4) begin
        $display("%s: %s: line %h of bank %0d stale in memory", test_name, what,
                 gate_flush_lines[i], bank_of_line(gate_flush_lines[i]));
      end
    end
  end
  soft_check(stale == 0, $sformatf(
             "%s: %0d of %0d dirty lines not in memory after the flush", what, stale, total));
  if (!finished) return;

  // every line left the L2, so each read misses
  wait_quiet();
  read_counters_lo(earlier);
  read_lines(gate_flush_lines);
  wait_quiet();
  read_counters_lo(later);
  soft_check(later[4] - earlier[4] == 32'(gate_flush_lines.size()), $sformatf(
             "%s: %0d misses reading back %0d lines after the flush",
             what,
             later[4] - earlier[4],
             gate_flush_lines.size()
             ));
  flush_cores();
endtask

task automatic test_gate_flush();
  /*verilator no_inline_task*/
  longint gate_from;
  int default_latency;
  bit finished;
  enable_clock_gating();
  gate_from = cycle;
  default_latency = u_mem.latency;
  foreach (bank_clock_edges[b]) bank_clock_edges[b] = 0;

  // A flush that never ends leaves MAINT_CMD busy, so no later round can start.
  finished = 1;
  for (int round = 0; round < 6 && finished; round++) begin
    case (round)
      0: gate_flush_round(round, 0, default_latency, 64'h3000, finished);
      1: gate_flush_round(round, 3, default_latency, 64'h3400, finished);
      2: gate_flush_round(round, -1, default_latency, 64'h3800, finished);
      3: gate_flush_round(round, 1, 20, 64'h3C00, finished);
      4: gate_flush_round(round, -1, 150, 64'h4000, finished);
      default: gate_flush_round(round, 0, 150, 64'h4400, finished);
    endcase
    if (!finished) begin
      $display("%s: the flush of round %0d never ended, later rounds not run", test_name, round);
    end
  end
  u_mem.latency = default_latency;
  if (!finished) return;
  end_check();
  report_clock_gating(gate_from);
endtask
