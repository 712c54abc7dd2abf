// PAIR DRAIN UNDER CONTINUOUS TRAFFIC
// Line X sits in SRAM way 0 of bank 1, and every core keeps an Atomic on X in flight, so some
// request always holds or waits for X. Pair 0 of bank 1 is then turned off. A drain step of X is
// refused at most eight times, after which new requests for X wait behind it, so the drain must
// end while the traffic still runs. The bound allows every step of the pair a pass, the eight
// refusals each behind every core's request for X, and the write-backs of the drain:
//   2 * SETS_PER_BANK * DRAIN_STEP_CYCLES + (8 + 1) * NUM_CORES * slowest Atomic + DRAIN_SLACK
localparam int DRAIN_STEP_CYCLES = 64;
localparam int DRAIN_SLACK = 4000;

bit drain_traffic_on = 0;
int drain_slowest = 0;
longint drain_atomics = 0;

task automatic drain_core_traffic(input int core, input line_t x);
  /*verilator no_inline_task*/
  while (drain_traffic_on) begin
    cmd_t cmd;
    result_t r;
    cmd = new_cmd(CMD_ATOMIC, x);
    cmd.addr[OFFSET_W-1:0] = 6'(8 * core);
    cmd.amo_op = AMO_ADD;
    cmd.size64 = 1;
    cmd.data = 64'(core + 1);
    run(core, cmd, r);
    drain_atomics++;
    if (r.latency > drain_slowest) drain_slowest = r.latency;
  end
endtask

task automatic test_drain_bound();
  /*verilator no_inline_task*/
  line_t x;
  result_t r;
  logic [31:0] status;
  longint started, finished, bound, limit;
  bit error;
  int bank;
  bank = 1;
  x = make_line(bank, 3, 64'h9100);

  // X into SRAM way 0: a store miss fills SRAM, and the mask leaves way 0 only
  for (int c = 0; c < NUM_CORES; c++) set_way_mask(c, 4'b0001, '0);
  store(0, x, r);
  evict(0, x, r);
  wait_quiet();
  for (int c = 0; c < NUM_CORES; c++) set_way_mask(c, '1, '1);

  drain_traffic_on = 1;
  for (int c = 0; c < NUM_CORES; c++) begin
    automatic int core = c;
    fork
      drain_core_traffic(core, x);
    join_none
  end
  tick(2000);

  apb_write(PAIR_GATE_ADDR, 32'h1 << (2 * bank), error);
  started = cycle;
  limit = 200_000;
  do begin
    apb_read(PAIR_STATUS_ADDR, status, error);
    tick(8);
  end while (!status[2*bank] && cycle - started < limit);
  finished = cycle;
  bound = 2 * SETS_PER_BANK * DRAIN_STEP_CYCLES + 9 * NUM_CORES * drain_slowest + DRAIN_SLACK;
  $display(
      "DRAIN bank %0d pair 0 under continuous Atomics on one of its lines: PAIR_STATUS after %0d cycles, bound %0d (slowest Atomic %0d cycles, %0d Atomics)",
      bank, finished - started, bound, drain_slowest, drain_atomics);
  soft_check(status[2*bank], $sformatf(
             "pair 0 of bank %0d still draining %0d cycles after PAIR_GATE, under traffic on line %h",
             bank,
             limit,
             x
             ));
  soft_check(finished - started <= bound, $sformatf(
             "the drain of pair 0 of bank %0d took %0d cycles under traffic, the bound is %0d",
             bank,
             finished - started,
             bound
             ));
  drain_traffic_on = 0;
  wait_idle();
  soft_check(sram_pair_pwr_en[2*bank] == 1'b0, $sformatf(
             "sram_pair_pwr_en %b after the drain of pair 0 of bank %0d", sram_pair_pwr_en, bank));

  apb_write(PAIR_GATE_ADDR, 32'h0, error);
  wait_pair_status(8'h00, "pair back on after the drain test");
  end_check();
endtask

// MISS STREAMS OVER DIRTY MRAM LINES (review case B4)
// Core c may allocate only SRAM way c and MRAM way 4 + c, and its stream lines have distinct
// sets, so every fill of the stream evicts a line that was left dirty in one of those two ways
// beforehand. Each miss then costs an AXI read and a write-back of a dirty line. The R channel
// is measured as in the clean miss stream, with the memory at 60 cycles.
task automatic prepare_dirty_ways(input int lines_per_core, input longint tag_base);
  /*verilator no_inline_task*/
  localparam int BATCH = 8;
  bit error;
  apb_write(STRESS_WQ_THRESHOLD_ADDR, 32'd31, error);
  for (int first = 0; first < lines_per_core; first += BATCH) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      line_t in_mram[$], in_sram[$];
      for (int i = first; i < first + BATCH && i < lines_per_core; i++) begin
        int bank, set;
        bank = bank_of_line(stream_lines[c][i]);
        set  = set_of_line(stream_lines[c][i]);
        in_mram.push_back(make_line(bank, set, tag_base + 64'(2 * (c * 4096 + i))));
        in_sram.push_back(make_line(bank, set, tag_base + 64'(2 * (c * 4096 + i) + 1)));
      end
      foreach (in_mram[k]) void'(push_cmd(c, new_cmd(CMD_LOAD, in_mram[k])));
      foreach (in_mram[k]) void'(push_cmd(c, new_cmd(CMD_STORE, in_mram[k])));
      foreach (in_mram[k]) void'(push_cmd(c, new_cmd(CMD_EVICT, in_mram[k])));
      foreach (in_sram[k]) void'(push_cmd(c, new_cmd(CMD_STORE, in_sram[k])));
      foreach (in_sram[k]) void'(push_cmd(c, new_cmd(CMD_EVICT, in_sram[k])));
    end
    wait_idle();
  end
  wait_quiet();
  apb_write(STRESS_WQ_THRESHOLD_ADDR, 32'd12, error);
endtask

task automatic test_stream_misses_dirty();
  /*verilator no_inline_task*/
  int window, lines;
  real r_share, w_share;
  logic [63:0] counts_before[EVENT_COUNTERS], counts_after[EVENT_COUNTERS];
  if (!$value$plusargs("WINDOW=%d", window)) window = 4000;
  if (!$value$plusargs("STREAM_LINES=%d", lines)) lines = 700;
  build_stream_lines(lines, 64'h8_0000);
  for (int c = 0; c < NUM_CORES; c++) set_way_mask(c, 4'(1 << c), 12'(1 << c));
  prepare_dirty_ways(lines, 64'h20_0000);
  snapshot(counts_before);
  $display("%s: %0d dirty lines placed in SRAM and MRAM at cycle %0d", test_name,
           2 * NUM_CORES * lines, cycle);

  stream(CMD_LOAD, 600, 0);
  open_window();
  stream(CMD_LOAD, window, 0);
  measuring = 0;
  r_share = percent(axi_r_beats, window_cycles);
  w_share = percent(axi_w_beats, window_cycles);
  $display(
      "BANDWIDTH stream_misses_dirty axi_r %.1f%% of %0d cycles (%0d beats), axi_w %.1f%% (%0d beats), memory latency %0d",
      r_share, window_cycles, axi_r_beats, w_share, axi_w_beats, u_mem.latency);
  report_window("stream_misses_dirty", 0.0, 0, 0);
  wait_idle();
  snapshot(counts_after);
  $display("%s: over the warm-up and window, %0d demand misses and %0d memory writes", test_name,
           counts_after[4] - counts_before[4], counts_after[6] - counts_before[6]);
  soft_check(axi_w_beats * 10 >= axi_r_beats * 9, $sformatf(
             "stream_misses_dirty: %0d W beats against %0d R beats, so fewer than nine misses in ten evicted a dirty line",
             axi_w_beats,
             axi_r_beats
             ));
  soft_check(r_share >= 80.0, $sformatf(
             "stream_misses_dirty: R channel busy in %.1f%% of the cycles, target 80%%", r_share));
  for (int c = 0; c < NUM_CORES; c++) set_way_mask(c, '1, '1);
  end_check();
endtask
