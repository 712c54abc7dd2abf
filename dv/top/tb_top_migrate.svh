// MIGRATION
localparam logic [11:0] WQ_THRESHOLD_ADDR = 12'h010;
localparam logic [11:0] MIGRATE_THRESHOLD_ADDR = 12'h01C;
localparam logic [11:0] ENERGY_WEIGHT_ADDR = 12'h030;
localparam int MIGRATE_SETUP_THRESHOLD = 3;

// PORT TALLIES
// Counted at the core ports and at the bank event ports, for the counter rules below.
longint tally_write_backs = 0;
longint tally_data_rsps = 0;
longint tally_atomic_rsps = 0;
longint tally_irq_rises = 0;
bit irq_before = 0;
longint read_shared_accept[NUM_CORES] = '{default: -1};
longint write_back_accept[NUM_CORES] = '{default: -1};
longint ack_accept[NUM_CORES] = '{default: -1};
longint migration_pulses[NUM_BANKS][$];

always @(posedge clk) begin
  if (!rst_n) begin
    tally_write_backs = 0;
    tally_data_rsps = 0;
    tally_atomic_rsps = 0;
    tally_irq_rises = 0;
    irq_before = 0;
    foreach (migration_pulses[b]) migration_pulses[b].delete();
  end else begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (core_req_valid[c] && core_req_ready[c] && core_req_last[c]) begin
        if (core_req_opcode[c] == REQ_WRITE_BACK) begin
          tally_write_backs++;
          write_back_accept[c] = cycle;
        end
        if (core_req_opcode[c] == REQ_READ_SHARED) read_shared_accept[c] = cycle;
      end
      if (core_rsp_valid[c] && core_rsp_ready[c] && core_rsp_last[c]) begin
        if (core_rsp_opcode[c] == RSP_DATA) tally_data_rsps++;
        if (core_rsp_opcode[c] == RSP_ATOMIC) tally_atomic_rsps++;
        if (core_rsp_opcode[c] == RSP_ACK) ack_accept[c] = cycle;
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_events[b].migration) migration_pulses[b].push_back(cycle);
    end
    if (irq && !irq_before) tally_irq_rises++;
    irq_before = irq;
  end
end

function automatic int migrations_between(input int bank, input longint from, input longint to);
  /*verilator no_inline_task*/
  int count;
  count = 0;
  foreach (migration_pulses[bank][i]) begin
    if (migration_pulses[bank][i] > from && migration_pulses[bank][i] <= to) count++;
  end
  return count;
endfunction

function automatic longint first_migration_after(input int bank, input longint from);
  /*verilator no_inline_task*/
  foreach (migration_pulses[bank][i]) begin
    if (migration_pulses[bank][i] > from) return migration_pulses[bank][i];
  end
  return -1;
endfunction

// CONFIGURATION
int unsigned mig_weight[8] = '{180, 180, 80, 690, 10, 10, 2000, 2000};

task automatic set_wq_threshold(input int wq);
  /*verilator no_inline_task*/
  bit error;
  apb_write(WQ_THRESHOLD_ADDR, 32'(wq), error);
endtask

task automatic mig_configure(input int threshold, input int wq);
  /*verilator no_inline_task*/
  bit error;
  apb_write(MIGRATE_THRESHOLD_ADDR, 32'(threshold), error);
  set_wq_threshold(wq);
endtask

task automatic mig_set_weight(input weight_e w, input int unsigned value);
  /*verilator no_inline_task*/
  bit error;
  apb_write(ENERGY_WEIGHT_ADDR + 12'(4 * int'(w)), 32'(value), error);
  mig_weight[w] = value;
endtask

// COUNTER RULES
longint base_write_backs, base_data_rsps, base_atomic_rsps;

task automatic mig_open(output logic [63:0] base[EVENT_COUNTERS]);
  /*verilator no_inline_task*/
  wait_quiet();
  snapshot(base);
  base_write_backs = tally_write_backs;
  base_data_rsps   = tally_data_rsps;
  base_atomic_rsps = tally_atomic_rsps;
endtask

function automatic longint delta_of(input logic [63:0] base[EVENT_COUNTERS],
                                    input logic [63:0] now[EVENT_COUNTERS], input int n);
  /*verilator no_inline_task*/
  return longint'(now[n] - base[n]);
endfunction

// Rules that follow from the counter table and the flows, for static placement with the reset
// way masks and no injected fault:
// * a swap starts from a write hit in MRAM and a demotion from an allocating pass;
// * an MRAM line write comes from a fill, a write hit, snoop data, an allocating WriteBack or a
//   migration, and a migration writes at most one line;
// * nothing is bypassed;
// * counter 5 counts exactly the WriteBacks taken at the core ports;
// * every write hit is a WriteBack or an Atomic, and every read hit or demand miss answers a
//   Data or AtomicData response.
task automatic mig_counter_rules(input logic [63:0] base[EVENT_COUNTERS], input string what,
                                 input bit need_migration);
  /*verilator no_inline_task*/
  logic [63:0] now[EVENT_COUNTERS];
  longint d[EVENT_COUNTERS];
  longint write_backs, data_rsps, atomic_rsps;
  wait_quiet();
  snapshot(now);
  foreach (d[n]) d[n] = delta_of(base, now, n);
  write_backs = tally_write_backs - base_write_backs;
  data_rsps   = tally_data_rsps - base_data_rsps;
  atomic_rsps = tally_atomic_rsps - base_atomic_rsps;
  $display(
      "%s: %s: migrations %0d, MRAM line writes %0d, write hits %0d SRAM %0d MRAM, read hits %0d SRAM %0d MRAM, misses %0d, bypasses %0d",
      test_name, what, d[10], d[9], d[2], d[3], d[0], d[1], d[4], d[11]);

  if (need_migration) soft_check(d[10] > 0, $sformatf("%s: counter 10 did not move", what));
  soft_check(d[10] <= d[3] + d[4] + d[5], $sformatf(
             "%s: %0d migrations, more than MRAM write hits, misses and WriteBacks (%0d)",
             what,
             d[10],
             d[3] + d[4] + d[5]
             ));
  soft_check(d[9] > 0 && d[9] <= d[3] + d[4] + d[5] + d[7] + d[10], $sformatf(
             "%s: %0d MRAM line writes against a bound of %0d",
             what,
             d[9],
             d[3] + d[4] + d[5] + d[7] + d[10]
             ));
  soft_check(d[11] == 0, $sformatf("%s: %0d bypassed fills with every way usable", what, d[11]));
  soft_check(
      d[5] == write_backs, $sformatf(
      "%s: counter 5 moved by %0d, the core ports took %0d WriteBacks", what, d[5], write_backs));
  soft_check(d[2] + d[3] <= write_backs + atomic_rsps, $sformatf(
             "%s: %0d write hits, more than %0d WriteBacks and %0d atomics",
             what,
             d[2] + d[3],
             write_backs,
             atomic_rsps
             ));
  soft_check(d[0] + d[1] + d[4] <= data_rsps + atomic_rsps, $sformatf(
             "%s: %0d read hits and misses, more than %0d Data and %0d AtomicData responses",
             what,
             d[0] + d[1] + d[4],
             data_rsps,
             atomic_rsps
             ));
endtask

// ONE WRITE HIT PER ATOMIC
// An Atomic over a line in either region, with no holder, another core in M, the requester in M
// or two cores in S, must move counters 2 and 3 together by exactly one. Snoop data merged
// first is not a write hit.
task automatic atomic_write_hits();
  /*verilator no_inline_task*/
  logic [63:0] earlier[EVENT_COUNTERS], later[EVENT_COUNTERS];
  result_t r;
  for (int region = 0; region < 2; region++) begin
    for (int holder = 0; holder < 4; holder++) begin
      line_t x;
      int core, other;
      longint hits;
      x = make_line(holder, 2 * region + 1, 64'hD_0000 + 64'(4 * region + holder));
      core = holder;
      other = (holder + 1) % NUM_CORES;
      if (region == 0) store(other, x, r);
      else load(other, x, r);
      evict(other, x, r);
      case (holder)
        1: store(other, x, r);
        2: store(core, x, r);
        3: begin
          load(core, x, r);
          load(other, x, r);
        end
        default: ;
      endcase
      wait_quiet();
      snapshot(earlier);
      atomic(core, addr_of(x) + 8, AMO_ADD, 1, 64'd3, 0, r);
      wait_quiet();
      snapshot(later);
      hits = delta_of(earlier, later, 2) + delta_of(earlier, later, 3);
      $display(
          "%s: Atomic over an %s line, holder case %0d: write hits %0d SRAM %0d MRAM, %0d misses, %0d snoops",
          test_name, region == 0 ? "SRAM" : "MRAM", holder, delta_of(earlier, later, 2), delta_of(
          earlier, later, 3), delta_of(earlier, later, 4), delta_of(earlier, later, 7));
      soft_check(hits == 1, $sformatf(
                 "Atomic over an %s line, holder case %0d: counters 2 and 3 moved by %0d",
                 region == 0 ? "SRAM" : "MRAM",
                 holder,
                 hits
                 ));
    end
  end
endtask

// NO WRITE HIT WITHOUT A WRITEBACK OR ATOMIC
// Requests that take dirty data from a holder in M write it into the L2 copy, which is not a
// write hit: ReadShared, ReadUnique, CleanShared and CleanInvalid over a line in either region.
task automatic snoop_data_write_hits();
  /*verilator no_inline_task*/
  logic [63:0] earlier[EVENT_COUNTERS], later[EVENT_COUNTERS];
  result_t r;
  string   names[4];
  names = '{"ReadShared", "ReadUnique", "CleanShared", "CleanInvalid"};
  for (int region = 0; region < 2; region++) begin
    for (int flow = 0; flow < 4; flow ++) begin
      line_t x;
      int holder, core;
      longint hits;
      x = make_line(flow, 2 * region + 9, 64'hE_0000 + 64'(4 * region + flow));
      holder = flow;
      core = (flow + 1) % NUM_CORES;
      if (region == 0) store(holder, x, r);
      else load(holder, x, r);
      evict(holder, x, r);
      store(holder, x, r);
      wait_quiet();
      snapshot(earlier);
      case (flow)
        0: load(core, x, r);
        1: store(core, x, r);
        2: clean(core, x, 0, r);
        default: clean(core, x, 1, r);
      endcase
      wait_quiet();
      snapshot(later);
      hits = delta_of(earlier, later, 2) + delta_of(earlier, later, 3);
      $display("%s: %s with an M holder over an %s line: write hits %0d SRAM %0d MRAM, %0d snoops",
               test_name, names[flow], region == 0 ? "SRAM" : "MRAM", delta_of(earlier, later, 2),
               delta_of(earlier, later, 3), delta_of(earlier, later, 7));
      soft_check(hits == 0, $sformatf(
                 "%s with an M holder over an %s line: counters 2 and 3 moved by %0d",
                 names[flow],
                 region == 0 ? "SRAM" : "MRAM",
                 hits
                 ));
      flush_cores();
    end
  end
endtask

// WRITE-HEAVY TRAFFIC
// The pool is a few sets of every bank. Half the picks go to the first six lines of a set, so
// the same lines are written again and again wherever the last fill or swap put them.
int     mig_ops = 1000;
int     mig_sets = 4;
int     mig_lines = 20;
longint mig_tag_base = 64'h9_0000;

function automatic line_t mig_line(input int bank, input int k, input int t);
  /*verilator no_inline_task*/
  return make_line(bank, (3 + 5 * k) % SETS_PER_BANK, mig_tag_base + t);
endfunction

function automatic line_t mig_pick();
  /*verilator no_inline_task*/
  int t;
  if ($urandom_range(1) == 0) t = $urandom_range((mig_lines < 6) ? mig_lines - 1 : 5);
  else t = $urandom_range(mig_lines - 1);
  return mig_line($urandom_range(NUM_BANKS - 1), $urandom_range(mig_sets - 1), t);
endfunction

function automatic cmd_t mig_atomic(input line_t x);
  /*verilator no_inline_task*/
  cmd_t cmd;
  cmd = legal_atomic(x, 12'($urandom));
  if ($urandom_range(3) == 0) begin
    cmd.amo_op = AMO_CAS;
    cmd.data   = amo_extract(current(x), int'(cmd.addr[OFFSET_W-1:0]), cmd.size64);
  end
  return cmd;
endfunction

// A reader only loads and drops lines. A writer mostly rewrites a line where it lives (load,
// store, WriteBack), which is a write hit in MRAM when the line was filled by a read.
function automatic void push_mig_script(input int core, input bit reader);
  /*verilator no_inline_task*/
  line_t x;
  int pick;
  x = mig_pick();
  pick = $urandom_range(99);
  if (reader) begin
    void'(push_cmd(core, new_cmd(CMD_LOAD, x)));
    if (pick < 60) void'(push_cmd(core, new_cmd(CMD_EVICT, x)));
    return;
  end
  if (pick < 40) begin
    void'(push_cmd(core, new_cmd(CMD_LOAD, x)));
    void'(push_cmd(core, new_cmd(CMD_STORE, x)));
    void'(push_cmd(core, new_cmd(CMD_EVICT, x)));
  end else if (pick < 55) begin
    void'(push_cmd(core, mig_atomic(x)));
  end else if (pick < 67) begin
    void'(push_cmd(core, new_cmd(CMD_LOAD, x)));
    void'(push_cmd(core, new_cmd(CMD_EVICT, x)));
  end else if (pick < 77) begin
    void'(push_cmd(core, new_cmd(CMD_STORE, x)));
  end else if (pick < 87) begin
    void'(push_cmd(core, new_cmd(CMD_EVICT, x)));
  end else if (pick < 93) begin
    void'(push_cmd(core, new_cmd(CMD_LOAD, x)));
  end else if (pick < 97) begin
    void'(push_cmd(core, new_cmd(CMD_CLEAN_SHARED, x)));
  end else begin
    void'(push_cmd(core, new_cmd(CMD_CLEAN_INVALID, x)));
  end
endfunction

// Cores 2 and 3 only read when readers is set. A core waits up to max_gap cycles between
// scripts.
task automatic migrate_traffic(input int scripts_per_core, input bit readers, input int max_gap);
  /*verilator no_inline_task*/
  int remaining[NUM_CORES];
  int gap[NUM_CORES];
  bit busy;
  foreach (remaining[c]) begin
    remaining[c] = scripts_per_core;
    gap[c] = 0;
  end
  do begin
    busy = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (remaining[c] > 0) begin
        busy = 1;
        if (gap[c] > 0) gap[c]--;
        else if (cmd_q[c].size() < 4) begin
          push_mig_script(c, readers && c >= 2);
          remaining[c]--;
          gap[c] = (max_gap > 0) ? $urandom_range(max_gap) : 0;
        end
      end
    end
    tick();
  end while (busy);
  wait_idle();
endtask

// RANDOM MIGRATION RUNS
// With +WQ_PHASES the run goes through WQ_THRESHOLD 2, 0 and 1. At 0 no migration may start
// and every fill goes to SRAM, so MRAM line writes come only from write hits in MRAM and snoop
// data. The block is quiet at each change, so nothing is in flight across it.
task automatic wq_zero_phase(input int scripts);
  /*verilator no_inline_task*/
  logic [63:0] earlier[EVENT_COUNTERS], later[EVENT_COUNTERS];
  longint d3, d7, d9, d10;
  wait_quiet();
  set_wq_threshold(0);
  snapshot(earlier);
  migrate_traffic(scripts, 0, 0);
  flush_cores();
  wait_quiet();
  snapshot(later);
  d3  = delta_of(earlier, later, 3);
  d7  = delta_of(earlier, later, 7);
  d9  = delta_of(earlier, later, 9);
  d10 = delta_of(earlier, later, 10);
  $display("%s: WQ_THRESHOLD 0: %0d migrations, %0d MRAM line writes, %0d MRAM write hits",
           test_name, d10, d9, d3);
  soft_check(d10 == 0, $sformatf("%0d migrations with WQ_THRESHOLD 0", d10));
  soft_check(d9 <= d3 + d7, $sformatf(
             "WQ_THRESHOLD 0: %0d MRAM line writes, more than %0d MRAM write hits and %0d snoops",
             d9,
             d3,
             d7
             ));
endtask

task automatic test_migrate_random();
  /*verilator no_inline_task*/
  logic [63:0] base[EVENT_COUNTERS];
  int threshold, wq;
  if (!$value$plusargs("OPS=%d", mig_ops)) mig_ops = 1000;
  if (!$value$plusargs("MIGRATE_THRESHOLD=%d", threshold)) threshold = 1;
  if (!$value$plusargs("WQ_THRESHOLD=%d", wq)) wq = 12;
  if (!$value$plusargs("MIG_SETS=%d", mig_sets)) mig_sets = 4;
  if (!$value$plusargs("MIG_LINES=%d", mig_lines)) mig_lines = 20;
  mig_configure(threshold, wq);
  $display("%s: MIGRATE_THRESHOLD %0d, %0d sets of %0d lines per bank", test_name, threshold,
           mig_sets, mig_lines);
  mig_open(base);
  if ($test$plusargs("WQ_PHASES")) begin
    set_wq_threshold(2);
    migrate_traffic(mig_ops / 2, 0, 0);
    wq_zero_phase(mig_ops / 4);
    set_wq_threshold(1);
    migrate_traffic(mig_ops / 4, 0, 0);
  end else begin
    migrate_traffic(mig_ops, 0, 0);
  end
  end_check();
  mig_counter_rules(base, "whole run", 1);
  compare_counters("end of the migration run");
endtask

// SET/WAY MAINTENANCE RACING A SWAP (review case L5)
// Every set/way command is checked on its own: maint_done stays clear while start reads one,
// is set once start reads zero, and is cleared again, so irq (with only maint_done enabled)
// must rise exactly once per command.
int mig_commands = 0;

function automatic line_t round_line(input int bank, input int set, input longint base,
                                     input int round, input int index);
  /*verilator no_inline_task*/
  return make_line(bank, set, base + 64'(16 * round + index));
endfunction

task automatic mig_maint_address(input int bank, input int set, input int way);
  /*verilator no_inline_task*/
  bit error;
  apb_write(MAINT_ADDR_LO_ADDR, 32'(set) | (32'(way) << 16), error);
  apb_write(MAINT_ADDR_HI_ADDR, 32'(bank) << 8, error);
endtask

task automatic mig_maint_start(input maint_op_e op);
  /*verilator no_inline_task*/
  bit error;
  apb_write(MAINT_CMD_ADDR, 32'h8000_0000 | 32'(op), error);
  mig_commands++;
endtask

// INT_STATUS is read ahead of MAINT_CMD, so a done bit seen with start still one was set early.
task automatic mig_maint_finish(input string what);
  /*verilator no_inline_task*/
  logic [31:0] command, status;
  bit error;
  bit finished;
  longint started;
  started  = cycle;
  finished = 0;
  while (cycle - started < MAINT_TIMEOUT) begin
    apb_read(INT_STATUS_ADDR, status, error);
    apb_read(MAINT_CMD_ADDR, command, error);
    soft_check(!(status[INT_MAINT_DONE] && command[31]), $sformatf(
               "%s: maint_done set while MAINT_CMD.start still reads one", what));
    if (!command[31]) begin
      finished = 1;
      break;
    end
  end
  soft_check(finished, $sformatf("%s: start still one after %0d cycles", what, MAINT_TIMEOUT));
  apb_read(INT_STATUS_ADDR, status, error);
  soft_check(status[INT_MAINT_DONE], $sformatf(
             "%s: maint_done not set after start returned to zero", what));
  apb_write(INT_STATUS_ADDR, 32'h1 << INT_MAINT_DONE, error);
endtask

// Four dirty SRAM lines, then eight MRAM lines of which every other one is dirty. The setup
// threshold keeps every write count below a swap.
task automatic fill_set(input line_t sram[$], input line_t mram[$]);
  /*verilator no_inline_task*/
  result_t r;
  foreach (sram[i]) begin
    store(i % NUM_CORES, sram[i], r);
    evict(i % NUM_CORES, sram[i], r);
  end
  foreach (mram[i]) begin
    load(i % NUM_CORES, mram[i], r);
    if (i % 2 == 1) store(i % NUM_CORES, mram[i], r);
    evict(i % NUM_CORES, mram[i], r);
  end
endtask

task automatic test_migrate_setway();
  /*verilator no_inline_task*/
  logic [63:0] base[EVENT_COUNTERS], earlier[EVENT_COUNTERS], later[EVENT_COUNTERS];
  line_t sram[$], mram[$], all[$];
  int rounds, races, rises;
  bit error;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 24;
  races = 0;
  apb_write(INT_STATUS_ADDR, 32'h7F, error);
  apb_write(INT_ENABLE_ADDR, 32'h1 << INT_MAINT_DONE, error);
  mig_open(base);
  tick(4);
  rises = tally_irq_rises;
  mig_commands = 0;

  for (int round = 0; round < rounds; round++) begin
    line_t hot;
    maint_op_e op;
    int bank, set, writer, first_way, seq, misses;
    longint start_cycle, end_cycle;
    result_t r;
    string   what;
    bank = round % NUM_BANKS;
    set  = (3 * (round / NUM_BANKS) + 1) % SETS_PER_BANK;
    op   = (round % 2 == 0) ? MAINT_CLEAN_SET_WAY : MAINT_CLEAN_INV_SET_WAY;
    sram.delete();
    mram.delete();
    for (int i = 0; i < 4; i++) sram.push_back(round_line(bank, set, 64'hA_0000, round, i));
    for (int i = 4; i < 12; i++) mram.push_back(round_line(bank, set, 64'hA_0000, round, i));
    all = {sram, mram};
    mig_configure(MIGRATE_SETUP_THRESHOLD, 12);
    fill_set(sram, mram);
    wait_quiet();

    // a write hit in MRAM asks for a swap, and the first command follows its Ack
    mig_configure(0, 12);
    hot = mram[$urandom_range(mram.size()-1)];
    writer = round % NUM_CORES;
    load(writer, hot, r);
    store(writer, hot, r);
    first_way = $urandom_range(NUM_WAYS - 1);
    mig_maint_address(bank, set, first_way);
    seq = push_cmd(writer, new_cmd(CMD_EVICT, hot));
    while (!results[writer][seq].done) tick();
    tick($urandom_range(6));
    start_cycle = cycle;
    what =
        $sformatf("round %0d %s bank %0d set %0d way %0d", round, op.name(), bank, set, first_way);
    mig_maint_start(op);
    mig_maint_finish(what);
    end_cycle = cycle;
    if (migrations_between(bank, start_cycle, end_cycle) > 0) races++;

    // the rest of the set
    for (int k = 1; k < NUM_WAYS; k++) begin
      int way;
      way = (first_way + k) % NUM_WAYS;
      mig_maint_address(bank, set, way);
      mig_maint_start(op);
      mig_maint_finish($sformatf(
                       "round %0d %s bank %0d set %0d way %0d", round, op.name(), bank, set, way));
    end

    // memory holds the latest value of every line, and a clean leaves every line in the L2
    foreach (all[i]) begin
      soft_check(
          memory_value(all[i]) == current(all[i]), $sformatf(
          "%s: memory of line %h is not the latest value after the set was done", what, all[i]));
    end
    wait_quiet();
    snapshot(earlier);
    foreach (all[i]) begin
      load((i + 1) % NUM_CORES, all[i], r);
      evict((i + 1) % NUM_CORES, all[i], r);
    end
    wait_quiet();
    snapshot(later);
    misses = int'(delta_of(earlier, later, 4));
    if (op == MAINT_CLEAN_SET_WAY) begin
      soft_check(misses == 0, $sformatf("%s: %0d of 12 lines missed after a clean", what, misses));
    end else begin
      soft_check(misses == all.size(), $sformatf(
                 "%s: %0d of 12 lines missed after a clean-invalidate", what, misses));
    end
  end

  tick(4);
  $display(
      "%s: %0d rounds, %0d commands, a migration of the bank ended during the first command in %0d rounds",
      test_name, rounds, mig_commands, races);
  soft_check(races > 0, "no round had a migration finish while its first command ran");
  soft_check(tally_irq_rises - rises == mig_commands, $sformatf(
             "irq rose %0d times for %0d commands with only maint_done enabled",
             tally_irq_rises - rises,
             mig_commands
             ));
  apb_write(INT_ENABLE_ADDR, 0, error);
  mig_counter_rules(base, "set/way rounds", 1);
  end_check();
  compare_counters("end of the set/way rounds");
endtask

// READS MEETING SWAPS (review case L2 at the top)
// One core rewrites an MRAM line of a set whose SRAM ways hold four lines that no core holds, so
// its WriteBack asks for a swap. Other cores read the hot line, or the SRAM lines one of which
// is the partner, after a random delay. Variants: one reader of the hot line, two readers of
// it, a reader of it and one of an SRAM line, a reader of every SRAM line.
int swap_rounds = 0;
int mid_swap_reads = 0;
int answered_before_commit = 0;

task automatic wait_write_back(input int core, input longint mark);
  /*verilator no_inline_task*/
  int waited;
  waited = 0;
  while (write_back_accept[core] <= mark) begin
    tick();
    waited++;
    if (waited > 20_000) fail($sformatf("core %0d WriteBack never accepted", core));
  end
endtask

task automatic mid_swap_round(input int round);
  /*verilator no_inline_task*/
  line_t sram[$];
  line_t hot;
  int bank, set, writer, reader, second, variant, seq_read;
  longint mark, wb_cycle, read_cycle, commit;
  result_t r;
  bank = round % NUM_BANKS;
  set  = (round / NUM_BANKS) % SETS_PER_BANK;
  for (int i = 0; i < SRAM_WAYS; i++) sram.push_back(round_line(bank, set, 64'hB_0000, round, i));
  hot = round_line(bank, set, 64'hB_0000, round, SRAM_WAYS);
  foreach (sram[i]) begin
    store(i % NUM_CORES, sram[i], r);
    evict(i % NUM_CORES, sram[i], r);
  end
  load(0, hot, r);
  evict(0, hot, r);
  wait_quiet();

  writer   = round % NUM_CORES;
  reader   = (writer + 1) % NUM_CORES;
  second   = (writer + 2) % NUM_CORES;
  variant  = (round / NUM_BANKS) % 4;
  seq_read = -1;
  load(writer, hot, r);
  store(writer, hot, r);
  mark = cycle;
  void'(push_cmd(writer, new_cmd(CMD_EVICT, hot)));
  wait_write_back(writer, mark);
  wb_cycle = write_back_accept[writer];
  tick($urandom_range(40));
  case (variant)
    0: seq_read = push_cmd(reader, new_cmd(CMD_LOAD, hot));
    1: begin
      void'(push_cmd(reader, new_cmd(CMD_LOAD, hot)));
      tick($urandom_range(4));
      void'(push_cmd(second, new_cmd(CMD_LOAD, hot)));
    end
    2: begin
      void'(push_cmd(reader, new_cmd(CMD_LOAD, hot)));
      void'(push_cmd(second, new_cmd(CMD_LOAD, sram[$urandom_range(SRAM_WAYS-1)])));
    end
    default: begin
      foreach (sram[i]) void'(push_cmd(reader, new_cmd(CMD_LOAD, sram[i])));
    end
  endcase
  wait_idle();
  tick(200);
  read_cycle = read_shared_accept[reader];

  // a lone reader after the WriteBack's Ack finds no other holder
  if (variant == 0 && read_cycle > ack_accept[writer]) begin
    soft_check(results[reader][seq_read].grant == GRANT_E, $sformatf(
               "round %0d: ReadShared of line %h with no other holder granted %s",
               round,
               hot,
               results[reader][seq_read].grant.name()
               ));
  end
  commit = first_migration_after(bank, wb_cycle);
  if (commit >= 0) begin
    swap_rounds++;
    if (variant != 3 && read_cycle > wb_cycle && read_cycle < commit) begin
      mid_swap_reads++;
      if (seq_read >= 0 && read_cycle + results[reader][seq_read].latency < commit) begin
        answered_before_commit++;
      end
    end
  end
  flush_cores();
endtask

task automatic test_migrate_snoop();
  /*verilator no_inline_task*/
  logic [63:0] base[EVENT_COUNTERS];
  int rounds;
  if (!$value$plusargs("OPS=%d", mig_ops)) mig_ops = 1000;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 32;
  mig_configure(0, 12);
  mig_open(base);
  for (int round = 0; round < rounds; round++) mid_swap_round(round);
  $display(
      "%s: %0d of %0d rounds saw a migration in the bank, %0d reads of the hot line were taken before it committed",
      test_name, swap_rounds, rounds, mid_swap_reads);
  $display("%s: %0d lone reads taken mid-swap had their first beat before the commit", test_name,
           answered_before_commit);
  soft_check(swap_rounds > 0, "no round saw a migration");
  soft_check(mid_swap_reads > 0,
             "no read of a hot line was taken between its WriteBack and the migration");

  // cores 0 and 1 rewrite lines that cores 2 and 3 keep reading
  if (!$value$plusargs("MIG_SETS=%d", mig_sets)) mig_sets = 3;
  if (!$value$plusargs("MIG_LINES=%d", mig_lines)) mig_lines = 12;
  mig_tag_base = 64'hC_0000;
  migrate_traffic(mig_ops, 1, 8);
  end_check();
  mig_counter_rules(base, "whole run", 1);
  compare_counters("end of the snoop run");
endtask

// ENERGY WITH MIGRATION
// Counter 15 must rise over a phase by exactly the weighted accesses the arrays and memory
// performed, migrations' SRAM and MRAM line reads and writes included.
task automatic energy_phase(input string what, input int scripts);
  /*verilator no_inline_task*/
  logic [63:0] earlier[EVENT_COUNTERS], later[EVENT_COUNTERS];
  access_counts_t accesses_before, accesses_after, accesses;
  int unsigned weight[ACCESS_KINDS];
  longint d[EVENT_COUNTERS];
  longint expected;
  wait_quiet();
  snapshot(earlier);
  array_counts(accesses_before);
  migrate_traffic(scripts, 0, 0);
  flush_cores();
  wait_quiet();
  snapshot(later);
  array_counts(accesses_after);
  array_delta(accesses_before, accesses_after, accesses);
  foreach (d[n]) d[n] = delta_of(earlier, later, n);
  foreach (weight[k]) weight[k] = mig_weight[k];
  expected = array_energy(accesses, weight);
  $display("%s: %s: energy %0d pJ, weighted array and memory accesses %0d pJ, %0d migrations,%s",
           test_name, what, d[15], expected, d[10], array_text(accesses));
  soft_check(d[10] > 0, $sformatf("%s: no migration in the phase", what));
  soft_check(d[15] == expected, $sformatf(
             "%s: counter 15 moved by %0d, the weighted array and memory accesses are %0d",
             what,
             d[15],
             expected
             ));
endtask

task automatic test_migrate_energy();
  /*verilator no_inline_task*/
  logic [63:0] base[EVENT_COUNTERS];
  int unsigned tag;
  if (!$value$plusargs("OPS=%d", mig_ops)) mig_ops = 1000;
  if (!$value$plusargs("MIG_SETS=%d", mig_sets)) mig_sets = 3;
  if (!$value$plusargs("MIG_LINES=%d", mig_lines)) mig_lines = 20;
  mig_configure(MIGRATE_SETUP_THRESHOLD, 12);
  atomic_write_hits();
  snoop_data_write_hits();
  mig_configure(0, 12);
  mig_open(base);
  energy_phase("reset weights", mig_ops);

  // random weights, written in a quiet period
  wait_quiet();
  mig_set_weight(W_SRAM_RD, $urandom_range(1, 4000));
  mig_set_weight(W_SRAM_WR, $urandom_range(1, 4000));
  mig_set_weight(W_MRAM_RD, $urandom_range(1, 4000));
  mig_set_weight(W_MRAM_WR, $urandom_range(1, 4000));
  tag = $urandom_range(1, 4000);
  mig_set_weight(W_TAG_RD, tag);
  mig_set_weight(W_TAG_WR, tag);
  mig_set_weight(W_MEM_RD, $urandom_range(1, 4000));
  mig_set_weight(W_MEM_WR, $urandom_range(1, 4000));
  energy_phase("random weights", mig_ops / 2);

  end_check();
  mig_counter_rules(base, "whole run", 1);
  compare_counters("end of the energy run");
endtask
