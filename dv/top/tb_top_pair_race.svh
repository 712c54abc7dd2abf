// WAY-PAIR CHANGES THAT MEET
localparam int PairProbeCore = 3;
localparam int PairRestTimeout = 50_000;

int pair_probe_tag = 0;

// At rest: STATUS.pwr_busy low and PAIR_STATUS equal to the gate value, on two reads in a row
task automatic pair_rest(input logic [7:0] gate, input string what, output bit reached);
  /*verilator no_inline_task*/
  logic [31:0] status, pair_status;
  longint started;
  int stable;
  bit error;
  started = cycle;
  stable  = 0;
  reached = 0;
  while (cycle - started < PairRestTimeout) begin
    apb_read(STATUS_ADDR, status, error);
    apb_read(PAIR_STATUS_ADDR, pair_status, error);
    stable = (!status[STATUS_PWR_BUSY] && pair_status[7:0] == gate) ? stable + 1 : 0;
    if (stable == 2) begin
      reached = 1;
      break;
    end
  end
  soft_check(reached, $sformatf(
             "%s: PAIR_STATUS %h pwr_busy %0d after %0d cycles, expected PAIR_STATUS %h at rest",
             what,
             pair_status[7:0],
             status[STATUS_PWR_BUSY],
             cycle - started,
             gate
             ));
endtask

task automatic check_pair_enables(input string what);
  /*verilator no_inline_task*/
  logic [31:0] pair_status;
  bit error;
  apb_read(PAIR_STATUS_ADDR, pair_status, error);
  soft_check(sram_pair_pwr_en == ~pair_status[7:0], $sformatf(
             "%s: sram_pair_pwr_en %b with PAIR_STATUS %b", what, sram_pair_pwr_en, pair_status[7:0]
             ));
endtask

// With the probe core's mask naming only the pair's two ways, a store miss fills the pair when
// it is on, and is bypassed when it is off. Another core then reads the line, an SRAM hit only
// when the fill landed in the pair.
task automatic probe_pair_fill(input int bank, input int pair, input bit on, input string what);
  /*verilator no_inline_task*/
  logic [31:0] earlier[PROBE_COUNTERS], later[PROBE_COUNTERS];
  int bypasses, sram_read_hits;
  result_t r;
  line_t   x;
  pair_probe_tag++;
  x = make_line(bank, pair_probe_tag % SETS_PER_BANK, 64'h9000 + pair_probe_tag);
  set_way_mask(PairProbeCore, 4'b0011 << (2 * pair), 12'h000);
  wait_quiet();
  read_counters_lo(earlier);
  store(PairProbeCore, x, r);
  evict(PairProbeCore, x, r);
  load(0, x, r);
  evict(0, x, r);
  wait_quiet();
  read_counters_lo(later);
  set_way_mask(PairProbeCore, 4'hF, 12'hFFF);
  bypasses = int'(later[11] - earlier[11]);
  sram_read_hits = int'(later[0] - earlier[0]);
  if (on) begin
    soft_check(bypasses == 0 && sram_read_hits == 1, $sformatf(
               "%s: pair %0d of bank %0d reads on, yet a fill for its ways gave %0d bypasses and %0d SRAM read hits",
               what,
               pair,
               bank,
               bypasses,
               sram_read_hits
               ));
  end else begin
    soft_check(bypasses > 0 && sram_read_hits == 0, $sformatf(
               "%s: pair %0d of bank %0d reads off, yet a fill for its ways gave %0d bypasses and %0d SRAM read hits",
               what,
               pair,
               bank,
               bypasses,
               sram_read_hits
               ));
  end
endtask

// Bank b starts from start_gate, the first write is sent, and the second follows offset cycles
// after it, both counted at the edge that ends the write's access phase. The APB model needs
// three cycles per write, so the shortest offset is 3.
task automatic pair_race(input int bank, input int offset, input logic [1:0] start_gate,
                         input logic [1:0] first, input logic [1:0] second, input string what,
                         output bit reached);
  /*verilator no_inline_task*/
  bit error;
  apb_write(PAIR_GATE_ADDR, 32'(start_gate) << (2 * bank), error);
  pair_rest(8'(start_gate) << (2 * bank), {what, ": start"}, reached);
  if (!reached) return;
  apb_write(PAIR_GATE_ADDR, 32'(first) << (2 * bank), error);
  tick(offset - 3);
  apb_write(PAIR_GATE_ADDR, 32'(second) << (2 * bank), error);
  pair_rest(8'(second) << (2 * bank), what, reached);
  if (!reached) return;
  check_pair_enables({what, ": at rest"});
endtask

task automatic test_pair_race();
  /*verilator no_inline_task*/
  bit reached;
  bit error;
  build_pool(1, 96);

  // both pairs off, both on, then pair 1 off again during pair 0's power-on
  for (int offset = 3; offset <= 40; offset++) begin
    int bank;
    string what;
    bank = offset % NUM_BANKS;
    what = $sformatf("bank %0d both pairs off, PAIR_GATE 0, pair 1 off %0d cycles later", bank,
                     offset);
    pair_race(bank, offset, 2'b11, 2'b00, 2'b10, what, reached);
    if (!reached) break;
    probe_pair_fill(bank, 0, 1, what);
    if (offset < 3 + NUM_BANKS) probe_pair_fill(bank, 1, 0, what);
    tick(200);
    check_pair_enables({what, ": 200 cycles later"});
  end

  // mirror: pair 0 on and pair 1 off, then pair 1's change withdrawn
  for (int offset = 3; offset <= 40 && reached; offset++) begin
    int bank;
    string what;
    bank = offset % NUM_BANKS;
    what = $sformatf("bank %0d pair 0 off, pair 0 on with pair 1 off, withdrawn %0d cycles later",
                     bank, offset);
    pair_race(bank, offset, 2'b01, 2'b10, 2'b00, what, reached);
    if (!reached) break;
    probe_pair_fill(bank, 1, 1, what);
    probe_pair_fill(bank, 0, 1, what);
  end

  if (!reached) begin
    $display("%s: the sweep stopped early, a pair transition did not come to rest", test_name);
    return;
  end
  apb_write(PAIR_GATE_ADDR, 0, error);
  pair_rest(8'h00, "every pair on at the end", reached);
  check_pair_enables("every pair on at the end");
  random_traffic(200);
  end_check();
endtask
