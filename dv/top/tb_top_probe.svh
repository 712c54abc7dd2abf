// PORT PROBES
// The monitors watch only the ports, and a test turns each of them on.
bit probe_order_on = 0;
bit probe_pwr_on = 0;

line_t probe_req_line[NUM_CORES][64];  // line of each accepted request, by ID
bit probe_rsp_open[NUM_CORES];  // a Data response has beats still to go
int probe_rsp_bank[NUM_CORES];
int probe_in_flight[NUM_CORES];
int probe_in_flight_peak[NUM_CORES];
longint probe_snoops_seen = 0;
longint probe_snoops_beside = 0;  // snoops presented beside a response of another bank
longint probe_order_errors = 0;
longint probe_id_freed[NUM_CORES][64];  // cycle of the last response beat of each ID
longint probe_quick_reuses = 0;  // requests accepted within two cycles of their ID's response
bit probe_req_low_q = 1;

// memory writes and clean requests
line_t probe_aw_queue[NUM_BANKS][$];
line_t probe_w_queue[$];  // W bursts follow AW order
longint probe_w_cycle[line_t];  // cycle of the last beat of the line's latest write
int probe_aw_open[line_t];  // AW issued, B not yet taken
longint probe_b_cycle[line_t];
logic [3:0] probe_req_opcode[NUM_CORES][64];
longint probe_req_cycle[NUM_CORES][64];
bit probe_clean_on = 0;
int probe_clean_acks = 0;
int probe_clean_writes = 0;
int probe_reads_of[line_t];  // AR handshakes by line
longint probe_pwr_falls = 0;
longint probe_pwr_errors = 0;

// A bank sends its responses and snoops to a core as one ordered stream, and the next message
// leaves only once the previous one is fully accepted. A snoop and a response of the same bank
// presented to one core in the same cycle, or a snoop between the beats of a response of its
// bank, therefore breaks the order whichever came first. Error Acks are left out because the
// specification does not say which unit sends them.
always @(posedge clk) begin
  if (!rst_n) begin
    foreach (probe_rsp_open[c]) begin
      probe_rsp_open[c] = 0;
      probe_in_flight[c] = 0;
      foreach (probe_id_freed[c][id]) probe_id_freed[c][id] = -100;
    end
  end else begin
    for (int c = 0; c < NUM_CORES; c++) begin
      int rsp_bank, snp_bank;
      if (core_req_valid[c] && core_req_ready[c] && core_req_last[c]) begin
        probe_req_line[c][core_req_id[c]] = line_of_addr(core_req_addr[c]);
        probe_in_flight[c]++;
        if (cycle - probe_id_freed[c][core_req_id[c]] <= 2) probe_quick_reuses++;
      end
      rsp_bank = bank_of_line(probe_req_line[c][core_rsp_id[c]]);
      snp_bank = int'(bank_of(core_snp_addr[c]));
      if (probe_order_on && core_snp_valid[c]) begin
        probe_snoops_seen++;
        if (core_rsp_valid[c] && !core_rsp_error[c] && rsp_bank == snp_bank) begin
          probe_order_errors++;
          soft_check(0, $sformatf(
                     "core %0d: snoop %0d for %h beside response id %0d of the same bank %0d",
                     c,
                     core_snp_id[c],
                     core_snp_addr[c],
                     core_rsp_id[c],
                     snp_bank
                     ));
        end else if (!core_rsp_valid[c] && probe_rsp_open[c] && probe_rsp_bank[c] == snp_bank) begin
          probe_order_errors++;
          soft_check(0, $sformatf(
                     "core %0d: snoop %0d for %h between the beats of a response of bank %0d",
                     c,
                     core_snp_id[c],
                     core_snp_addr[c],
                     snp_bank
                     ));
        end else if (core_rsp_valid[c] || probe_rsp_open[c]) begin
          probe_snoops_beside++;
        end
      end
      if (core_rsp_valid[c] && core_rsp_ready[c]) begin
        probe_rsp_open[c] = !core_rsp_last[c];
        probe_rsp_bank[c] = rsp_bank;
        if (core_rsp_last[c]) begin
          probe_in_flight[c]--;
          probe_id_freed[c][core_rsp_id[c]] = cycle;
        end
      end
      if (probe_in_flight[c] > probe_in_flight_peak[c]) begin
        probe_in_flight_peak[c] = probe_in_flight[c];
      end
    end
  end
end

// pwr_accept and pwr_deny must be low in every cycle after one in which pwr_req was low.
always @(posedge clk) begin
  if (probe_pwr_on && rst_n && probe_req_low_q && (pwr_accept || pwr_deny)) begin
    probe_pwr_errors++;
    soft_check(0, $sformatf(
               "pwr_accept %0d pwr_deny %0d in the cycle after one with pwr_req low",
               pwr_accept,
               pwr_deny
               ));
  end
  if (rst_n && !pwr_req && !probe_req_low_q) probe_pwr_falls++;
  probe_req_low_q <= !pwr_req;
end

task automatic probe_order_report();
  /*verilator no_inline_task*/
  $display("%s: %0d snoops watched, %0d beside a response of another bank", test_name,
           probe_snoops_seen, probe_snoops_beside);
  $display("%s: peak requests in flight %0d %0d %0d %0d", test_name, probe_in_flight_peak[0],
           probe_in_flight_peak[1], probe_in_flight_peak[2], probe_in_flight_peak[3]);
  soft_check(probe_snoops_seen > 0, "no snoop was presented, so the stream order went unchecked");
endtask

// RANDOM TRAFFIC UNDER THE PORT PROBES
// The knobs of the memory and core models pick the corner: interleaved R beats, noise in the
// unused request fields, or every request ID of a core in flight.
task automatic test_probe_random();
  /*verilator no_inline_task*/
  int peak_wanted;
  int peak;
  probe_order_on = 1;
  foreach (probe_in_flight_peak[c]) probe_in_flight_peak[c] = 0;
  test_random();
  probe_order_report();
  if ($test$plusargs("AXI_R_INTERLEAVE")) begin
    $display("%s: %0d R beats sent inside another burst", test_name, u_mem.interleaved_beats);
    soft_check(u_mem.interleaved_beats > 100, $sformatf(
               "only %0d R beats were interleaved", u_mem.interleaved_beats));
  end
  if ($test$plusargs("ID_REUSE")) begin
    $display("%s: %0d requests took an ID within two cycles of its response", test_name,
             probe_quick_reuses);
    soft_check(probe_quick_reuses > 100, $sformatf(
               "only %0d requests reused an ID at once", probe_quick_reuses));
  end
  if ($value$plusargs("PEAK_IN_FLIGHT=%d", peak_wanted)) begin
    peak = 0;
    foreach (probe_in_flight_peak[c]) begin
      if (probe_in_flight_peak[c] > peak) peak = probe_in_flight_peak[c];
    end
    soft_check(peak >= peak_wanted, $sformatf(
               "at most %0d requests of a core were in flight, the test wants %0d", peak,
               peak_wanted));
  end
endtask

// POWER-DOWN ANSWER AFTER THE REQUEST FALLS
line_t probe_lines[$];

task automatic probe_pwr_traffic(input longint tag_base);
  /*verilator no_inline_task*/
  int sets[$];
  power_lines.delete();
  all_sets(sets, SETS_PER_BANK <= 64 ? 2 : SETS_PER_BANK / 16);
  populate(sets, tag_base);
  foreach (power_lines[i]) probe_lines.push_back(power_lines[i]);
  flush_cores();
  tick(200);
endtask

task automatic probe_expect_silent(input int cycles, input string what);
  /*verilator no_inline_task*/
  int answered;
  answered = 0;
  repeat (cycles) begin
    tick();
    if (pwr_accept || pwr_deny) answered++;
  end
  soft_check(answered == 0, $sformatf(
             "%s: accept or deny high in %0d cycles with pwr_req low", what, answered));
endtask

task automatic test_probe_pwr_release();
  /*verilator no_inline_task*/
  pwr_outcome_e outcome;
  int cycles, full;
  int drops[3];
  logic [63:0] falls_before;
  probe_pwr_on = 1;

  // accepted, then released: accept falls at once and the L2 resumes without a checkpoint
  probe_pwr_traffic(64'h4100);
  power_down_accept("first request", full);
  u_pwr.release_request();
  tick(2);
  soft_check(!pwr_accept, "pwr_accept still high two edges after pwr_req fell");
  probe_expect_silent(50, "after the accepted request fell");
  read_lines(probe_lines);
  flush_cores();
  tick(200);

  // denied by a waiting request, then released
  u_pwr.raise();
  void'(push_cmd(1, new_cmd(CMD_LOAD, make_line(2, 1, 64'h4F00))));
  u_pwr.wait_answer(60_000, outcome, cycles);
  soft_check(outcome == PWR_DENY, $sformatf(
             "request with a core request in flight answered %s", outcome.name()));
  u_pwr.release_request();
  tick(2);
  soft_check(!pwr_deny, "pwr_deny still high two edges after pwr_req fell");
  probe_expect_silent(50, "after the denied request fell");
  wait_idle();
  flush_cores();
  tick(200);

  // dropped before any answer at three points of the power-down; the request comes back
  // after one low cycle, and no deny condition holds, so it must be accepted
  drops = '{full / 8 + 1, full / 2, full - full / 8};
  foreach (drops[i]) begin
    string what;
    what = $sformatf("request dropped after %0d of %0d cycles", drops[i], full);
    probe_pwr_traffic(64'h4200 + 64'h100 * i);
    falls_before = probe_pwr_falls;
    u_pwr.raise();
    u_pwr.wait_answer(drops[i], outcome, cycles);
    if (outcome != PWR_NONE) begin
      $display("%s: %s: answered %s before the drop", test_name, what, outcome.name());
    end
    u_pwr.release_request();
    u_pwr.raise();
    u_pwr.wait_answer(120_000, outcome, cycles);
    soft_check(probe_pwr_falls > falls_before, {what, ": pwr_req never seen low"});
    soft_check(outcome != PWR_NONE, $sformatf(
               "%s: no answer to the request raised again one cycle later", what));
    $display("%s: %s: request raised again, answered %s after %0d cycles", test_name, what,
             outcome.name(), cycles);

    // A deny is the abort's answer, because the request fell before it was answered. The next
    // request after a release must then be accepted.
    if (outcome != PWR_ACCEPT) begin
      u_pwr.release_request();
      wait_pwr_idle();
      probe_expect_silent(20, {what, ", released after the deny"});
      u_pwr.request(120_000, outcome, cycles);
      soft_check(outcome == PWR_ACCEPT, $sformatf(
                 "%s: the request after the deny was answered %s after %0d cycles", what,
                 outcome.name(), cycles));
      if (outcome != PWR_ACCEPT) begin
        u_pwr.release_request();
        wait_pwr_idle();
        continue;
      end
    end

    // power is cut after the accept, so the checkpoint must bring back every line
    power_cycle(1);
    wait_ready();
    expect_restored(1, what);
    expect_restore_error(0, what);
    read_lines(probe_lines);
    flush_cores();
  end

  // dropped mid-way and left low: no answer, and a later reset finds no checkpoint
  probe_pwr_traffic(64'h4600);
  u_pwr.raise();
  u_pwr.wait_answer(full / 2, outcome, cycles);
  u_pwr.release_request();
  probe_expect_silent(full * 2, "request dropped mid-way and left low");
  wait_pwr_idle();
  rewrite_lines(probe_lines);
  flush_cores();
  apply_reset();
  wait_ready();
  expect_restored(0, "reset after a request dropped mid-way");
  read_lines(probe_lines);
  $display("%s: pwr_req fell %0d times, %0d answers seen after a low cycle", test_name,
           probe_pwr_falls, probe_pwr_errors);
  end_check();
endtask

// POWER-DOWN REQUEST BESIDE A MAINTENANCE START
// The APB write's access phase is the cycle between the second and third edge of the task, and
// pwr_req raised after the first edge is first seen at the third. An offset of 1 puts the first
// sample of pwr_req on the write's own cycle, 2 on the cycle after it.
task automatic probe_maint_and_request(input logic [31:0] command, input logic [31:0] addr_lo,
                                       input logic [31:0] addr_hi, input int offset,
                                       input string what);
  /*verilator no_inline_task*/
  pwr_outcome_e outcome;
  int cycles;
  bit error, done;
  logic [31:0] status;
  apb_write(MAINT_ADDR_LO_ADDR, addr_lo, error);
  apb_write(MAINT_ADDR_HI_ADDR, addr_hi, error);
  apb_write(INT_STATUS_ADDR, 32'h1 << INT_MAINT_DONE, error);
  fork
    apb_write(MAINT_CMD_ADDR, command, error);
    begin
      tick(offset);
      u_pwr.raise();
    end
  join
  u_pwr.wait_answer(60_000, outcome, cycles);
  soft_check(outcome == PWR_DENY, $sformatf(
             "%s, pwr_req first seen %0d cycles after the MAINT_CMD write: %s after %0d cycles",
             what, offset - 1, outcome.name(), cycles));
  $display("%s: %s offset %0d: answered %s after %0d cycles", test_name, what, offset,
           outcome.name(), cycles);
  u_pwr.release_request();
  maint_wait(what, done);
  apb_read(INT_STATUS_ADDR, status, error);
  soft_check(status[INT_MAINT_DONE], {what, ": maint_done not set after the operation"});
  apb_write(INT_STATUS_ADDR, 32'h1 << INT_MAINT_DONE, error);
  wait_pwr_idle();
endtask

task automatic test_probe_maint_pwr();
  /*verilator no_inline_task*/
  line_t x;
  logic [ADDR_W-1:0] addr;
  pwr_outcome_e outcome;
  int cycles;
  probe_pwr_on = 1;
  x = make_line(3, 5, 64'h5100);
  addr = addr_of(x);
  for (int offset = 1; offset <= 2; offset++) begin
    probe_pwr_traffic(64'h5000 + 64'h10 * offset);
    probe_maint_and_request(32'h8000_0005, 0, 0, offset, "reserved operation 5");
    probe_maint_and_request(32'h8000_0007, 0, 0, offset, "reserved operation 7");
    probe_maint_and_request(32'h8000_0002, addr[31:0], 32'(addr[ADDR_W-1:32]), offset,
                            "clean by address of a line not in the L2");
    probe_maint_and_request(32'h8000_0000, 32'h3 | (32'h2 << 16), 32'h1 << 8, offset,
                            "clean by set/way");
    probe_maint_and_request(32'h8000_0008, 0, 0, offset, "flush all");
  end

  // the same state without a maintenance start is accepted
  flush_cores();
  tick(200);
  u_pwr.request(120_000, outcome, cycles);
  soft_check(outcome == PWR_ACCEPT, $sformatf(
             "control request without maintenance answered %s", outcome.name()));
  u_pwr.release_request();
  wait_pwr_idle();
  read_lines(probe_lines);
  end_check();
endtask

// APB ERRORS AND THE EVENT LATCH
localparam int ProbeCounter = 5;  // WriteBacks received, one per WriteBack

task automatic probe_refused(input logic [11:0] addr, input string what);
  /*verilator no_inline_task*/
  logic [31:0] data;
  bit error;
  apb_read(addr, data, error);
  soft_check(error && data == 0, $sformatf(
             "%s: read of %h returned %h pslverr %0d", what, addr, data, error));
  apb_write(addr, 32'hFFFF_FFFF, error);
  soft_check(error, $sformatf("%s: write of %h completed without pslverr", what, addr));
endtask

task automatic probe_one_write_back(input line_t x);
  /*verilator no_inline_task*/
  result_t r;
  store(0, x, r);
  evict(0, x, r);
  wait_idle();
  tick(100);
endtask

task automatic test_probe_apb();
  /*verilator no_inline_task*/
  logic [11:0] misaligned[$];
  logic [31:0] data;
  logic [63:0] reading;
  longint unused;
  bit error;
  int lo, hi;
  lo = int'(event_lo_addr(ProbeCounter));
  hi = lo + 4;

  // misaligned accesses fail and change nothing
  misaligned = '{
      12'h001,
      12'h003,
      12'h009,
      12'h00A,
      12'h00B,
      12'h012,
      12'h061,
      12'h063,
      12'h071,
      12'h081,
      12'h086,
      12'h09D,
      12'h0C3,
      12'(lo + 1),
      12'(hi + 2)
  };
  foreach (misaligned[i]) probe_refused(misaligned[i], "misaligned");
  apb_expect(12'h008, 0, "CTRL after misaligned writes");
  apb_expect(12'h010, 12, "WQ_THRESHOLD after misaligned writes");
  apb_expect(12'h060, 0, "MAINT_CMD after misaligned writes");
  apb_expect(12'h070, 0, "PAIR_GATE after misaligned writes");
  apb_expect(12'h084, 0, "INT_ENABLE after misaligned writes");
  apb_expect(12'h0C0, 0, "PERF0 after misaligned writes");
  tick(500);
  soft_check(sram_pair_pwr_en == '1, $sformatf(
             "sram_pair_pwr_en %b after a misaligned write near PAIR_GATE", sram_pair_pwr_en));
  apb_expect(12'h074, 0, "PAIR_STATUS after misaligned writes");
  apb_expect(INT_STATUS_ADDR, 0, "INT_STATUS after misaligned writes");
  read_counter(ProbeCounter, reading, unused);
  soft_check(reading == 0, $sformatf("counter %0d reads %h after misaligned writes",
                                     ProbeCounter, reading));

  // refused accesses between the two halves of a read keep the latch
  write_counter(ProbeCounter, 64'h0000_0000_FFFF_FFFF);
  apb_read(12'(lo), data, error);
  soft_check(data == 32'hFFFF_FFFF, $sformatf("EVENT_LO reads %h after the write", data));
  probe_one_write_back(fresh_line());
  probe_refused(12'(lo + 1), "misaligned, inside the latch");
  probe_refused(12'h180, "unmapped, inside the latch");
  apb_write(12'h000, 32'h1, error);
  soft_check(error, "write to ID without pslverr");
  apb_expect(12'h008, 0, "CTRL inside the latch");
  apb_expect(12'(hi), 0, "EVENT_HI after refused accesses, the latched word");
  apb_expect(12'(hi), 1, "EVENT_HI read a second time, the live word");
  apb_expect(12'(lo), 0, "EVENT_LO after the carry");

  // a refused write to the high half neither drops the latch nor changes the counter
  write_counter(ProbeCounter, 64'h0000_0001_FFFF_FFFF);
  apb_read(12'(lo), data, error);
  probe_one_write_back(fresh_line());
  u_apb.write(12'(hi + 1), 32'h0000_00AA, 4'hF, error);
  soft_check(error, "misaligned write inside EVENT_HI without pslverr");
  apb_expect(12'(hi), 1, "EVENT_HI after a refused write, the latched word");
  read_counter(ProbeCounter, reading, unused);
  soft_check(reading == 64'h0000_0002_0000_0000, $sformatf(
             "counter %0d reads %h after a refused write, expected 2_0000_0000", ProbeCounter,
             reading));

  // control: a read of another EVENT_LO drops the latch
  write_counter(ProbeCounter, 64'h0000_0002_FFFF_FFFF);
  apb_read(12'(lo), data, error);
  apb_read(event_lo_addr(ProbeCounter - 1), data, error);
  probe_one_write_back(fresh_line());
  apb_expect(12'(hi), 3, "EVENT_HI after another counter was read, the live word");
  end_check();
endtask

// WAY PAIRS BESIDE A POWER-DOWN
task automatic probe_wait_pairs(input logic [7:0] expected, input string what);
  /*verilator no_inline_task*/
  logic [31:0] status;
  bit error;
  int waited;
  waited = 0;
  do begin
    apb_read(PAIR_STATUS_ADDR, status, error);
    waited++;
  end while (status[7:0] != expected && waited < 20_000);
  soft_check(status[7:0] == expected, $sformatf(
             "%s: PAIR_STATUS %h, expected %h", what, status[7:0], expected));
  tick(2);
  soft_check(sram_pair_pwr_en == ~expected, $sformatf(
             "%s: sram_pair_pwr_en %b with PAIR_STATUS %h", what, sram_pair_pwr_en, expected));
endtask

task automatic test_probe_pair_during_pwr();
  /*verilator no_inline_task*/
  pwr_outcome_e outcome;
  logic [31:0] status;
  bit error, lost_power;
  int cycles;
  probe_pwr_on = 1;

  // a pair-off written while the power-down runs waits for it, so the pairs keep power
  probe_pwr_traffic(64'h6000);
  u_pwr.raise();
  tick(20);
  apb_write(PAIR_GATE_ADDR, 32'h55, error);
  lost_power = 0;
  cycles = 0;
  while (!pwr_accept && !pwr_deny && cycles < 120_000) begin
    tick();
    cycles++;
    if (sram_pair_pwr_en != '1) lost_power = 1;
  end
  soft_check(pwr_accept, $sformatf(
             "power-down with a PAIR_GATE write in it: accept %0d deny %0d after %0d cycles",
             pwr_accept, pwr_deny, cycles));
  soft_check(!lost_power, "a way pair lost power while the power-down was in progress");
  apb_read(PAIR_STATUS_ADDR, status, error);
  soft_check(status == 0, $sformatf("PAIR_STATUS %h at accept", status));

  // released, so the L2 resumes and the waiting transitions run
  u_pwr.release_request();
  probe_wait_pairs(8'h55, "pair 0 of every bank off after the resume");
  read_lines(probe_lines);
  flush_cores();

  // a power-down request while a pair transition drains dirty lines is denied
  probe_pwr_traffic(64'h6400);
  apb_write(PAIR_GATE_ADDR, 32'hFF, error);
  tick(20);
  u_pwr.request(60_000, outcome, cycles);
  apb_read(PAIR_STATUS_ADDR, status, error);
  soft_check(outcome == PWR_DENY, $sformatf(
             "request 20 cycles after a PAIR_GATE write answered %s with PAIR_STATUS %h",
             outcome.name(), status[7:0]));
  $display("%s: request during a pair drain answered %s after %0d cycles, PAIR_STATUS %h",
           test_name, outcome.name(), cycles, status[7:0]);
  u_pwr.release_request();
  probe_wait_pairs(8'hFF, "every pair off");
  wait_pwr_idle();

  // every pair back on, then a power-down that restores
  apb_write(PAIR_GATE_ADDR, 32'h00, error);
  probe_wait_pairs(8'h00, "every pair on again");
  read_lines(probe_lines);
  flush_cores();
  tick(200);
  power_down_accept("after the pairs came back", cycles);
  power_cycle(1);
  wait_ready();
  expect_restored(1, "wake after the pair transitions");
  read_lines(probe_lines);
  end_check();
endtask

// POISON ON EVERY PATH TO MEMORY
// A taken WriteBack gives the line the writer's poison bit, and snoop data brings its own. Every
// later write of the line to memory must carry the bit in wuser, whichever request or operation
// writes it.
typedef enum int {
  POISON_CLEAN_INVALID,
  POISON_CLEAN_SHARED,
  POISON_MAINT_CLEAN_INVALID,
  POISON_MAINT_CLEAN,
  POISON_FLUSH_ALL,
  POISON_PAIR_DRAIN,
  POISON_POWER_DOWN,
  POISON_SNOOP_CLEAN_INVALID,
  POISON_SNOOP_CLEAN_SHARED
} poison_path_e;

int probe_poison_failures[int];

task automatic probe_memory_poison(input line_t x, input bit expected, input longint since,
                                   input poison_path_e path, input string what);
  /*verilator no_inline_task*/
  bit written;
  written = probe_w_cycle.exists(x) && probe_w_cycle[x] > since;
  soft_check(written, {what, ": the line was not written to memory"});
  if (!written) return;
  if (u_mem.mem_poison[x] != expected) begin
    if (!probe_poison_failures.exists(int'(path))) probe_poison_failures[int'(path)] = 0;
    probe_poison_failures[int'(path)]++;
  end
  soft_check(u_mem.mem_poison[x] == expected, $sformatf(
             "%s: memory write of %h (last W beat at cycle %0d) carried wuser %0d, expected %0d",
             what, x, probe_w_cycle[x], u_mem.mem_poison[x], expected));
  soft_check(u_mem.mem[x] == current(x), $sformatf(
             "%s: memory of %h is not the written line", what, x));
endtask

function automatic line_data_t probe_pattern();
  /*verilator no_inline_task*/
  line_data_t value;
  for (int w = 0; w < WORDS_PER_LINE; w++) value[WORD_W*w+:WORD_W] = {$urandom, $urandom};
  return value;
endfunction

task automatic probe_poison_case(input bit mram, input bit poisoned_fill, input bit new_poison,
                                 input poison_path_e path);
  /*verilator no_inline_task*/
  result_t r;
  line_t x;
  longint since;
  string what;
  bit done;
  what = $sformatf("%s, %s fill%s, line poison %0d", path.name(), mram ? "MRAM" : "SRAM",
                   poisoned_fill ? " with RRESP error" : "", new_poison);
  x = fresh_line();
  if (poisoned_fill) u_mem.inject_read_error(x);
  if (mram) begin
    load(0, x, r);
    expect_result(r, RSP_DATA, GRANT_E, {what, ": ReadShared"});
  end else begin
    store(0, x, r);
  end
  soft_check(r.poison == poisoned_fill, $sformatf("%s: fill poison %0d", what, r.poison));

  // the core overwrites the whole line
  gen_core[0].u_l1.rewrite_line(x, probe_pattern(), new_poison);
  if (new_poison) poisoned[x] = 1;
  else poisoned.delete(x);
  read_error_line.delete(x);
  since = cycle;

  if (path == POISON_SNOOP_CLEAN_SHARED || path == POISON_SNOOP_CLEAN_INVALID) begin
    // another core's clean collects the dirty data by snoop
    clean(1, x, path == POISON_SNOOP_CLEAN_INVALID, r);
    expect_result(r, RSP_ACK, GRANT_I, {what, ": clean request"});
    probe_memory_poison(x, new_poison, since, path, what);

    // A read served from memory gets no poison, because the R channel carries none. A read hit
    // after CleanShared finds the snooped data in the L2 copy, which must still be poisoned.
    // The AXI reads of the line tell the two apart.
    begin
      int reads_before;
      bit missed;
      reads_before = probe_reads_of.exists(x) ? probe_reads_of[x] : 0;
      poisoned.delete(x);
      gen_core[2].u_l1.allow_either_poison(x, 1);
      load(2, x, r);
      gen_core[2].u_l1.allow_either_poison(x, 0);
      missed = probe_reads_of.exists(x) && probe_reads_of[x] > reads_before;
      soft_check(path == POISON_SNOOP_CLEAN_SHARED || missed, {
                 what, ": read after CleanInvalid served without a memory read"});
      soft_check(r.poison == (new_poison && !missed), $sformatf(
                 "%s: read after the clean %s returned poison %0d", what,
                 missed ? "missed and" : "hit and", r.poison));
    end
  end else begin
    evict(0, x, r);
    expect_result(r, RSP_ACK, GRANT_I, {what, ": WriteBack"});
    tick(100);
    load(1, x, r);
    soft_check(r.rsp_op == RSP_DATA && r.poison == new_poison, $sformatf(
               "%s: read after the WriteBack returned poison %0d", what, r.poison));
    load(2, x, r);
    soft_check(r.poison == new_poison, $sformatf(
               "%s: second reader got poison %0d", what, r.poison));
    evict(1, x, r);
    evict(2, x, r);
    tick(100);
    case (path)
      POISON_CLEAN_INVALID: clean(3, x, 1, r);
      POISON_CLEAN_SHARED: clean(3, x, 0, r);
      POISON_MAINT_CLEAN_INVALID: maint_addr(MAINT_CLEAN_INV_ADDR, x, what, done);
      POISON_MAINT_CLEAN: maint_addr(MAINT_CLEAN_ADDR, x, what, done);
      POISON_FLUSH_ALL: maint_run(MAINT_CLEAN_INV_SET_WAY, 1, 0, 0, what, done);
      POISON_PAIR_DRAIN: begin
        bit error;
        logic [7:0] pairs;
        pairs = 8'(3 << (2 * bank_of_line(x)));
        apb_write(PAIR_GATE_ADDR, 32'(pairs), error);
        probe_wait_pairs(pairs, what);
        apb_write(PAIR_GATE_ADDR, 0, error);
        probe_wait_pairs(0, what);
      end
      default: begin
        int cycles;
        flush_cores();
        tick(200);
        power_down_accept(what, cycles);
        u_pwr.release_request();
        wait_pwr_idle();
      end
    endcase
    probe_memory_poison(x, new_poison, since, path, what);
  end
  flush_cores();
  poisoned.delete(x);
  touched.delete(x);
endtask

task automatic test_probe_poison();
  /*verilator no_inline_task*/
  for (int path = 0; path <= int'(POISON_SNOOP_CLEAN_SHARED); path++) begin
    for (int mram = 0; mram < 2; mram++) begin
      // a pair drain and a power-down write only SRAM lines to memory
      if (mram && (path == int'(POISON_PAIR_DRAIN) || path == int'(POISON_POWER_DOWN))) continue;
      if (path < int'(POISON_SNOOP_CLEAN_INVALID)) begin
        probe_poison_case(1'(mram), 1, 0, poison_path_e'(path));
        probe_poison_case(1'(mram), 1, 1, poison_path_e'(path));
      end
      probe_poison_case(1'(mram), 0, 1, poison_path_e'(path));
    end
  end
  foreach (probe_poison_failures[path]) begin
    poison_path_e failed;
    failed = poison_path_e'(path);
    $display("%s: %s: %0d memory writes with the wrong wuser", test_name, failed.name(),
             probe_poison_failures[path]);
  end
  end_check();
endtask

// RESET IN THE MIDDLE OF MAINTENANCE, PAIR TRANSITIONS AND TRAFFIC
task automatic test_probe_reset_mid_ops();
  /*verilator no_inline_task*/
  logic [31:0] data;
  logic [63:0] reading;
  longint unused;
  bit error;
  for (int round = 0; round < 4; round++) begin
    logic [31:0] command;
    int delay;
    probe_lines.delete();
    probe_pwr_traffic(64'h7000 + 64'h400 * round);
    apb_write(INT_ENABLE_ADDR, 32'h7F, error);
    apb_write(CTRL_ADDR, 32'h4, error);
    apb_write(PAIR_GATE_ADDR, (round % 2 == 0) ? 32'hFF : 32'h0, error);
    apb_write(MAINT_CMD_ADDR, 32'h8000_0008, error);
    foreach (probe_lines[i]) begin
      if (i % 3 == 0) void'(push_cmd(i % NUM_CORES, new_cmd(CMD_STORE, probe_lines[i])));
      if (i % 3 == 1) void'(push_cmd(i % NUM_CORES, new_cmd(CMD_LOAD, probe_lines[i])));
    end
    delay = 20 + $urandom_range(200) + 300 * round;
    tick(delay);
    apb_read(MAINT_CMD_ADDR, command, error);
    $display("%s: round %0d: reset %0d cycles into the flush, MAINT_CMD %h", test_name, round,
             delay, command);

    apply_reset();
    soft_check(sram_pair_pwr_en == '1, $sformatf(
               "round %0d: sram_pair_pwr_en %b in the cycle after reset", round, sram_pair_pwr_en));
    wait_ready();
    expect_restored(0, $sformatf("round %0d: reset without a checkpoint", round));
    soft_check(sram_pair_pwr_en == '1 && !irq, $sformatf(
               "round %0d: sram_pair_pwr_en %b irq %0d at l2_ready", round, sram_pair_pwr_en, irq));
    apb_expect(CTRL_ADDR, 0, "CTRL after reset");
    apb_expect(MAINT_CMD_ADDR, 0, "MAINT_CMD after reset");
    apb_expect(PAIR_GATE_ADDR, 0, "PAIR_GATE after reset");
    apb_expect(PAIR_STATUS_ADDR, 0, "PAIR_STATUS after reset");
    apb_expect(INT_STATUS_ADDR, 0, "INT_STATUS after reset");
    apb_expect(INT_ENABLE_ADDR, 0, "INT_ENABLE after reset");
    apb_expect(STATUS_ADDR, 1, "STATUS after reset");
    for (int n = 0; n < EVENT_COUNTERS; n++) begin
      read_counter(n, reading, unused);
      soft_check(reading == 0, $sformatf("round %0d: counter %0d reads %0d after reset", round,
                                         n, reading));
    end
    for (int n = 0; n < 4; n++) apb_expect(12'h0C0 + 12'(4 * n), 0, "PERF after reset");

    // the block works after the reset: a flush all, then traffic over the same lines
    apb_write(MAINT_CMD_ADDR, 32'h8000_0008, error);
    tick(4);
    begin
      bit done;
      maint_wait($sformatf("round %0d: flush all after reset", round), done);
    end
    read_lines(probe_lines);
    flush_cores();
  end
  build_pool(1, 192);
  random_traffic(300);
  end_check();
endtask

// CLEAN ACKS AFTER THE WRITE RESPONSE
// Writes of one bank complete in order, so each B is matched to the oldest AW of its ID.

always @(posedge clk) begin
  if (!rst_n) begin
    foreach (probe_aw_queue[b]) probe_aw_queue[b].delete();
    probe_aw_open.delete();
    probe_w_queue.delete();
  end else begin
    if (m_axi_awvalid && m_axi_awready) begin
      line_t line;
      line = line_of_addr(m_axi_awaddr);
      probe_aw_queue[m_axi_awid[AXI_ID_W-1-:BANK_W]].push_back(line);
      probe_w_queue.push_back(line);
      if (!probe_aw_open.exists(line)) probe_aw_open[line] = 0;
      probe_aw_open[line]++;
    end
    if (m_axi_arvalid && m_axi_arready) begin
      line_t line;
      line = line_of_addr(m_axi_araddr);
      if (!probe_reads_of.exists(line)) probe_reads_of[line] = 0;
      probe_reads_of[line]++;
    end
    if (m_axi_wvalid && m_axi_wready && m_axi_wlast && probe_w_queue.size() > 0) begin
      line_t line;
      line = probe_w_queue.pop_front();
      probe_w_cycle[line] = cycle;
    end
    if (m_axi_bvalid && m_axi_bready &&
        probe_aw_queue[m_axi_bid[AXI_ID_W-1-:BANK_W]].size() > 0) begin
      line_t line;
      line = probe_aw_queue[m_axi_bid[AXI_ID_W-1-:BANK_W]].pop_front();
      probe_aw_open[line]--;
      if (probe_aw_open[line] == 0) probe_aw_open.delete(line);
      probe_b_cycle[line] = cycle;
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      if (core_req_valid[c] && core_req_ready[c] && core_req_last[c]) begin
        probe_req_opcode[c][core_req_id[c]] = core_req_opcode[c];
        probe_req_cycle[c][core_req_id[c]] = cycle;
      end
      if (probe_clean_on && core_rsp_valid[c] && core_rsp_ready[c] &&
          (probe_req_opcode[c][core_rsp_id[c]] == REQ_CLEAN_SHARED ||
           probe_req_opcode[c][core_rsp_id[c]] == REQ_CLEAN_INVALID)) begin
        line_t line;
        line = probe_req_line[c][core_rsp_id[c]];
        probe_clean_acks++;
        if (probe_b_cycle.exists(line) &&
            probe_b_cycle[line] > probe_req_cycle[c][core_rsp_id[c]]) begin
          probe_clean_writes++;
        end
        soft_check(!probe_aw_open.exists(line), $sformatf(
                   "core %0d: Ack to clean id %0d for %h while a write of the line waits for B",
                   c, core_rsp_id[c], line));
      end
    end
  end
end

// With only maint_done enabled, irq must rise after the last write response of the operation.
task automatic probe_maint_clean(input line_t x, input logic [2:0] op, input string what);
  /*verilator no_inline_task*/
  logic [ADDR_W-1:0] addr;
  bit error;
  longint started, rose;
  int waited;
  addr = addr_of(x);
  apb_write(INT_STATUS_ADDR, 32'h1 << INT_MAINT_DONE, error);
  apb_write(INT_ENABLE_ADDR, 32'h1 << INT_MAINT_DONE, error);
  apb_write(MAINT_ADDR_LO_ADDR, addr[31:0], error);
  apb_write(MAINT_ADDR_HI_ADDR, 32'(addr[ADDR_W-1:32]), error);
  if (probe_b_cycle.exists(x)) probe_b_cycle.delete(x);
  apb_write(MAINT_CMD_ADDR, 32'h8000_0000 | 32'(op), error);
  started = cycle;
  waited = 0;
  while (!irq && waited < MAINT_TIMEOUT) begin
    tick();
    waited++;
  end
  rose = cycle;
  soft_check(irq, {what, ": maint_done never raised irq"});
  soft_check(probe_b_cycle.exists(x) && probe_b_cycle[x] > started, {
             what, ": no memory write of the dirty line"});
  if (probe_b_cycle.exists(x)) begin
    soft_check(rose > probe_b_cycle[x], $sformatf(
               "%s: irq rose at cycle %0d, the write response came at %0d", what, rose,
               probe_b_cycle[x]));
  end
  apb_write(INT_ENABLE_ADDR, 0, error);
  apb_write(INT_STATUS_ADDR, 32'h1 << INT_MAINT_DONE, error);
  expect_memory_latest(x, what);
endtask

task automatic test_probe_clean_ack();
  /*verilator no_inline_task*/
  result_t r;
  int rounds;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 12;
  probe_clean_on = 1;
  for (int i = 0; i < rounds; i++) begin
    line_t x;
    int c;
    c = i % NUM_CORES;

    // dirty in the L2 only, in SRAM and in MRAM
    x = fresh_line();
    make_dirty_sram(c, x);
    clean((c + 1) % NUM_CORES, x, i % 2, r);
    x = fresh_line();
    make_dirty_mram(c, x);
    clean((c + 2) % NUM_CORES, x, i % 2, r);

    // dirty in an L1, collected by SnpClean or SnpInvalid
    x = fresh_line();
    store(c, x, r);
    clean((c + 3) % NUM_CORES, x, i % 2, r);
    flush_cores();

    // clean by address and clean-invalidate by address
    x = fresh_line();
    make_dirty_sram(c, x);
    tick(400);
    probe_maint_clean(x, 3'(2 + i % 2), $sformatf("round %0d: maintenance by address", i));
  end
  $display("%s: %0d clean Acks watched, %0d of them after a memory write of their line",
           test_name, probe_clean_acks, probe_clean_writes);
  soft_check(probe_clean_writes >= 3 * rounds, $sformatf(
             "only %0d clean requests wrote their line", probe_clean_writes));
  end_check();
endtask
