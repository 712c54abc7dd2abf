// SOFT CHECKS
// Failures are counted and the test goes on, so one run shows every broken rule.
function automatic void soft_check(input bit condition, input string message);
  /*verilator no_inline_task*/
  bt_tb_pkg::check(condition, $sformatf("%s: cycle %0d: %s", test_name, cycle, message));
endfunction

// COUNTER ACCESS
localparam logic [11:0] INT_STATUS_ADDR = 12'h080;
localparam logic [11:0] INT_ENABLE_ADDR = 12'h084;
localparam int INT_AXI_WRITE_ERROR = 3;
localparam int INT_COUNTER_OVERFLOW = 6;

function automatic logic [11:0] event_lo_addr(input int n);
  /*verilator no_inline_task*/
  return 12'h100 + 12'(8 * n);
endfunction

task automatic read_counter(input int n, output logic [63:0] reading, output longint lo_cycle);
  /*verilator no_inline_task*/
  logic [31:0] lo, hi;
  bit error;
  apb_read(event_lo_addr(n), lo, error);
  lo_cycle = cycle;
  apb_read(event_lo_addr(n) + 12'h4, hi, error);
  reading = {hi, lo};
endtask

task automatic write_counter(input int n, input logic [63:0] count);
  /*verilator no_inline_task*/
  bit error;
  apb_write(event_lo_addr(n) + 12'h4, count[63:32], error);
  apb_write(event_lo_addr(n), count[31:0], error);
endtask

task automatic snapshot(output logic [63:0] values[EVENT_COUNTERS]);
  /*verilator no_inline_task*/
  longint unused;
  for (int n = 0; n < EVENT_COUNTERS; n++) read_counter(n, values[n], unused);
endtask

// Wait until every core is idle and no bank has reported an event for a while, so the MRAM
// write queues have drained and the counters stand still.
task automatic wait_quiet();
  /*verilator no_inline_task*/
  wait_idle();
  do tick(50); while (cycle - last_event_cycle < 400);
endtask

task automatic expect_delta(input logic [63:0] earlier[EVENT_COUNTERS],
                            input logic [63:0] later[EVENT_COUNTERS], input int n,
                            input longint expected, input string what);
  /*verilator no_inline_task*/
  longint seen;
  seen = longint'(later[n] - earlier[n]);
  soft_check(seen == expected, $sformatf(
             "%s: counter %0d moved by %0d, expected %0d", what, n, seen, expected));
endtask

// Every counter against the event model at a quiet point, counter 15 against the weighted array
// and memory accesses.
task automatic compare_counters(input string when);
  /*verilator no_inline_task*/
  for (int n = 0; n < EVENT_COUNTERS; n++) begin
    logic [63:0] reading;
    longint unused;
    read_counter(n, reading, unused);
    soft_check(reading == event_model[n], $sformatf(
               "%s: counter %0d reads %0d, the model %s %0d",
               when,
               n,
               reading,
               (n == EVENT_COUNTERS - 1) ? "from the array and memory accesses is" :
                   "from the bank events is",
               event_model[n]
               ));
  end
endtask

// ATOMICS
// holder 0: the L2 only; 1: another core in M; 2: the requester in M; 3: both in S
task automatic place_holder(input int core, input int other, input line_t x, input int holder);
  /*verilator no_inline_task*/
  result_t r;
  case (holder)
    1: store(other, x, r);
    2: store(core, x, r);
    3: begin
      load(core, x, r);
      load(other, x, r);
    end
    default: begin
      load(other, x, r);
      evict(other, x, r);
    end
  endcase
endtask

task automatic check_atomic(input int core, input int other, input line_t x, input int offset,
                            input logic [3:0] op, input bit size64, input int holder,
                            input logic [63:0] operand, input logic [63:0] swap, input string what);
  /*verilator no_inline_task*/
  result_t r;
  line_data_t earlier, later;
  logic [63:0] old;
  string tag;
  tag = $sformatf("%s op %0d size64 %0d offset %0d holder %0d", what, op, size64, offset, holder);
  earlier = current(x);
  old = amo_extract(earlier, offset, size64);
  later = amo_insert(earlier, offset, size64, amo_compute(op, size64, old, operand, swap));
  atomic(core, addr_of(x) + offset, op, size64, operand, swap, r);
  soft_check(r.rsp_op == RSP_ATOMIC && !r.error && r.data == old, $sformatf(
             "%s: response %s error %0d old %h, expected AtomicData with %h",
             tag,
             r.rsp_op.name(),
             r.error,
             r.data,
             old
             ));
  soft_check(state_of(core, x) == MESI_I && state_of(other, x) == MESI_I, $sformatf(
             "%s: a core still holds the line (%s, %s)",
             tag,
             state_of(
                 core, x
             ).name(),
             state_of(
                 other, x
             ).name()
             ));
  soft_check(current(x) == later, $sformatf("%s: reference line after the atomic differs", tag));

  // the next reader must see the new value
  load((core + 2) % NUM_CORES, x, r);
  evict((core + 2) % NUM_CORES, x, r);
endtask

task automatic test_atomics();
  /*verilator no_inline_task*/
  int count;
  count = 0;
  for (int op = 0; op <= AMO_CAS; op++) begin
    for (int size64 = 0; size64 < 2; size64++) begin
      for (int offset = 0; offset < LINE_BYTES; offset += size64 ? 8 : 4) begin
        for (int compare_hit = 0; compare_hit < ((op == AMO_CAS) ? 2 : 1); compare_hit++) begin
          line_t x;
          int core, other, holder;
          logic [63:0] operand, swap, old;
          string what;
          x = fresh_line();
          core = count % NUM_CORES;
          other = (core + 1) % NUM_CORES;
          holder = (count / 2) % 4;
          place_holder(core, other, x, holder);
          old = amo_extract(current(x), offset, 1'(size64));
          operand = {$urandom, $urandom};
          swap = {$urandom, $urandom};
          what = "atomic";
          // half the operands differ from the old value in the sign bit only
          if (op >= AMO_SMIN && op <= AMO_UMAX && count % 2 == 1) begin
            operand = old ^ (size64 ? 64'h8000_0000_0000_0000 : 64'h8000_0000);
          end
          if (op == AMO_CAS) begin
            operand = (compare_hit == 1) ? old : old ^ 64'h1;
            what = (compare_hit == 1) ? "cas hit" : "cas miss";
          end
          check_atomic(core, other, x, offset, 4'(op), 1'(size64), holder, operand, swap, what);
          count++;
        end
      end
    end
  end
  $display("%s: %0d legal atomics", test_name, count);
  illegal_atomics();
  end_check();
endtask

// Reserved operations and misaligned addresses are refused with Ack and error, and change
// neither the line nor the holder.
task automatic illegal_atomics();
  /*verilator no_inline_task*/
  result_t r;
  line_t x;
  int refused;
  int holder;
  holder = 1;
  refused = 0;
  x = fresh_line();
  store(holder, x, r);
  for (int size64 = 0; size64 < 2; size64++) begin
    for (int offset = 0; offset < LINE_BYTES; offset++) begin
      for (int op = 0; op < 16; op++) begin
        int core;
        int snoops;
        if (amo_legal(4'(op), 1'(size64), offset)) continue;
        // every misaligned offset with a legal op, and every reserved op at two offsets
        if (op > AMO_CAS && offset % 8 != 0) continue;
        if (op > AMO_CAS && offset > 8) continue;
        if (op <= AMO_CAS && op != (offset % (AMO_CAS + 1))) continue;
        core   = (refused % 3 == 0) ? holder : (holder + 1 + refused % 3) % NUM_CORES;
        snoops = snoops_of(holder, x);
        atomic(core, addr_of(x) + offset, 4'(op), 1'(size64), {$urandom, $urandom}, {
               $urandom, $urandom}, r);
        soft_check(r.rsp_op == RSP_ACK && r.error && r.grant == GRANT_I, $sformatf(
                   "illegal atomic op %0d size64 %0d offset %0d from core %0d: response %s error %0d",
                   op,
                   size64,
                   offset,
                   core,
                   r.rsp_op.name(),
                   r.error
                   ));
        soft_check(snoops_of(holder, x) == snoops && state_of(holder, x) == MESI_M, $sformatf(
                   "illegal atomic op %0d offset %0d: the M holder was snooped or lost the line",
                   op,
                   offset
                   ));
        refused++;
      end
    end
  end
  $display("%s: %0d illegal atomics refused", test_name, refused);
  load((holder + 1) % NUM_CORES, x, r);
endtask

// WAY MASKS
localparam logic [11:0] WAY_MASK_ADDR = 12'h050;

task automatic set_way_mask(input int core, input logic [SRAM_WAYS-1:0] sram,
                            input logic [MRAM_WAYS-1:0] mram);
  /*verilator no_inline_task*/
  bit error;
  apb_write(WAY_MASK_ADDR + 12'(4 * core), {4'b0, mram, 12'b0, sram}, error);
endtask

function automatic line_t line_in_set(input int bank, input int set, input int index);
  /*verilator no_inline_task*/
  return make_line(bank, set, 64'h7_0000 + 64'(index));
endfunction

task automatic test_masks();
  /*verilator no_inline_task*/
  logic [63:0] earlier[EVENT_COUNTERS], later[EVENT_COUNTERS];
  result_t r;
  line_t a, b, c, x, y, z, w;
  int ops;
  int reads;
  if (!$value$plusargs("OPS=%d", ops)) ops = 1500;

  // core 0: one SRAM and one MRAM way; core 1: no SRAM way; core 2: no MRAM way
  set_way_mask(0, 4'b0010, 12'b0000_0000_0010);
  set_way_mask(1, 4'b0000, 12'hFFF);
  set_way_mask(2, 4'b1111, 12'h000);

  // Three reads of one set by core 0 fill its single MRAM way in turn, so only the last
  // stays in the L2.
  a = line_in_set(1, 3, 1);
  b = line_in_set(1, 3, 2);
  c = line_in_set(1, 3, 3);
  load(0, a, r);
  load(0, b, r);
  load(0, c, r);
  void'(push_cmd(0, new_cmd(CMD_FLUSH, '0)));
  wait_quiet();
  snapshot(earlier);
  load(3, c, r);
  evict(3, c, r);
  wait_quiet();
  snapshot(later);
  expect_delta(earlier, later, 1, 1, "core 0 one MRAM way: last line read");
  expect_delta(earlier, later, 4, 0, "core 0 one MRAM way: last line read");
  snapshot(earlier);
  load(3, a, r);
  evict(3, a, r);
  load(3, b, r);
  evict(3, b, r);
  wait_quiet();
  snapshot(later);
  expect_delta(earlier, later, 4, 2, "core 0 one MRAM way: the two replaced lines");

  // An empty SRAM mask sends a store miss to MRAM, an empty MRAM mask sends a read miss to SRAM
  x = fresh_line();
  y = fresh_line();
  store(1, x, r);
  evict(1, x, r);
  load(2, y, r);
  evict(2, y, r);
  wait_quiet();
  snapshot(earlier);
  load(3, x, r);
  evict(3, x, r);
  wait_quiet();
  snapshot(later);
  expect_delta(earlier, later, 1, 1, "core 1 without SRAM ways: its written line");
  expect_delta(earlier, later, 0, 0, "core 1 without SRAM ways: its written line");
  snapshot(earlier);
  load(3, y, r);
  evict(3, y, r);
  wait_quiet();
  snapshot(later);
  expect_delta(earlier, later, 0, 1, "core 2 without MRAM ways: its read line");
  expect_delta(earlier, later, 1, 0, "core 2 without MRAM ways: its read line");

  // Both masks empty: fills bypass the L2 and a WriteBack goes to memory
  set_way_mask(0, 4'b0000, 12'h000);
  z = fresh_line();
  snapshot(earlier);
  reads = u_mem.reads_done;
  load(0, z, r);
  evict(0, z, r);
  load(3, z, r);
  evict(3, z, r);
  wait_quiet();
  snapshot(later);
  expect_delta(earlier, later, 11, 1, "core 0 without ways: bypassed read");
  expect_delta(earlier, later, 4, 2, "core 0 without ways: bypassed read read again");
  soft_check(u_mem.reads_done == reads + 2, $sformatf(
             "bypassed line read %0d times from memory, expected 2", u_mem.reads_done - reads));
  w = fresh_line();
  store(0, w, r);
  evict(0, w, r);
  wait_quiet();
  soft_check(memory_value(w) == current(w),
             "core 0 without ways: its WriteBack did not reach memory");

  // random traffic under the masks: core 0 none, 1 no SRAM, 2 no MRAM, 3 one way per region
  set_way_mask(3, 4'b0100, 12'b0000_1000_0000);
  build_pool(1, 48);
  random_traffic(ops);
  end_check();
  set_way_mask(0, 4'b0001, 12'h000);
  set_way_mask(1, 4'b0000, 12'h001);
  random_traffic(ops / 2);
  end_check();
endtask

// WRITE HITS, MISSES AND READ HITS
task automatic test_counters();
  /*verilator no_inline_task*/
  logic [63:0] earlier[EVENT_COUNTERS], later[EVENT_COUNTERS];
  result_t r;
  line_t x, y, z;
  int seq_read, seq_write;

  // ReadUnique miss fills SRAM, the taken WriteBack hits it
  x = fresh_line();
  snapshot(earlier);
  store(0, x, r);
  evict(0, x, r);
  wait_quiet();
  snapshot(later);
  expect_delta(earlier, later, 4, 1, "ReadUnique miss and WriteBack");
  expect_delta(earlier, later, 5, 1, "ReadUnique miss and WriteBack");
  expect_delta(earlier, later, 2, 1, "WriteBack taken over an SRAM line");
  expect_delta(earlier, later, 3, 0, "WriteBack taken over an SRAM line");

  // ReadShared miss fills MRAM with E, the core writes it and the WriteBack hits MRAM
  y = fresh_line();
  snapshot(earlier);
  load(1, y, r);
  store(1, y, r);
  soft_check(r.hit, "store to an E line was not an L1 hit");
  evict(1, y, r);
  wait_quiet();
  snapshot(later);
  expect_delta(earlier, later, 4, 1, "ReadShared miss and WriteBack");
  expect_delta(earlier, later, 5, 1, "ReadShared miss and WriteBack");
  expect_delta(earlier, later, 3, 1, "WriteBack taken over an MRAM line");
  expect_delta(earlier, later, 2, 0, "WriteBack taken over an MRAM line");

  // a WriteBack that crosses a SnpShared is dropped and hits nothing
  z = fresh_line();
  store(2, z, r);
  wait_quiet();
  snapshot(earlier);
  snoop_hold[2] = 1;
  seq_read = push_cmd(3, new_cmd(CMD_LOAD, z));
  wait_snoop(2, z);
  seq_write = push_cmd(2, new_cmd(CMD_EVICT, z));
  wait_request(2, REQ_WRITE_BACK);
  snoop_hold[2] = 0;
  wait_quiet();
  snapshot(later);
  expect_delta(earlier, later, 5, 1, "dropped WriteBack");
  expect_delta(earlier, later, 2, 0, "dropped WriteBack");
  expect_delta(earlier, later, 3, 0, "dropped WriteBack");
  expect_delta(earlier, later, 4, 0, "dropped WriteBack");
  evict(3, z, r);

  // an Atomic on the SRAM line, then read hits in each region
  snapshot(earlier);
  atomic(2, addr_of(x), AMO_ADD, 1, 64'd5, 0, r);
  wait_quiet();
  snapshot(later);
  expect_delta(earlier, later, 2, 1, "Atomic over an SRAM line");
  expect_delta(earlier, later, 4, 0, "Atomic over an SRAM line");
  snapshot(earlier);
  load(3, x, r);
  load(2, y, r);
  wait_quiet();
  snapshot(later);
  expect_delta(earlier, later, 0, 1, "read hits in SRAM and MRAM");
  expect_delta(earlier, later, 1, 1, "read hits in SRAM and MRAM");
  expect_delta(earlier, later, 4, 0, "read hits in SRAM and MRAM");
  end_check();
  wait_quiet();
  compare_counters("end of test");
endtask

// ENERGY ESTIMATE
task automatic test_energy();
  /*verilator no_inline_task*/
  int ops;
  bit error;
  if (!$value$plusargs("OPS=%d", ops)) ops = 1000;
  build_pool(SETS_PER_BANK <= 64, 96);
  random_traffic(ops);
  end_check();
  wait_quiet();
  compare_counters("default weights");
  $display("%s: energy estimate %0d pJ over %0d cycles", test_name, event_model[15], cycle);

  // new weights in a quiet period
  for (int i = 0; i < 8; i++) begin
    apb_write(12'h030 + 12'(4 * i), 32'($urandom_range(1, 4000)), error);
  end
  random_traffic(ops / 2);
  end_check();
  wait_quiet();
  compare_counters("random weights");
endtask

// COUNTER READS AND WRITES UNDER TRAFFIC
bit background = 0;

task automatic background_traffic();
  /*verilator no_inline_task*/
  while (background) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (cmd_q[c].size() < 4) void'(push_cmd(c, random_cmd()));
    end
    tick();
  end
endtask

// A read of EVENT_LO and then EVENT_HI must never go backwards or jump, also when the low word
// wraps between the two reads. The counter gains at most two tag accesses per bank and cycle.
// The check does not depend on when a counter write takes effect, which is checked at the end.
task automatic counter_pairs(input int n, input int rounds, output int straddled);
  /*verilator no_inline_task*/
  straddled = 0;
  for (int round = 0; round < rounds; round++) begin
    logic [63:0] start, previous;
    longint previous_cycle;
    bit error;
    start = {32'(round + 1), 32'hFFFF_FFFF - 32'($urandom_range(60))};
    // clear the low word first, so that it cannot carry into the new high word
    apb_write(event_lo_addr(n), 32'h0, error);
    apb_write(event_lo_addr(n) + 12'h4, start[63:32], error);
    apb_write(event_lo_addr(n), start[31:0], error);
    previous = start;
    previous_cycle = cycle;
    for (int poll = 0; poll < 6; poll++) begin
      logic [63:0] reading;
      longint at;
      longint step;
      read_counter(n, reading, at);
      step = longint'(reading - previous);
      if (reading[63:32] == 32'(round + 2)) straddled++;
      soft_check(step >= 0 && step <= 2 * NUM_BANKS * (at - previous_cycle + 8), $sformatf(
                 "counter %0d read as %h at cycle %0d after %h at cycle %0d",
                 n,
                 reading,
                 at,
                 previous,
                 previous_cycle
                 ));
      previous = reading;
      previous_cycle = at;
    end
  end
endtask

task automatic test_counter_rules();
  /*verilator no_inline_task*/
  int straddled;
  logic [63:0] reading;
  longint unused;
  build_pool(SETS_PER_BANK <= 64, 64);

  // consistent 64-bit reads across the low-word wrap, under traffic
  background = 1;
  fork
    background_traffic();
  join_none
  tick(200);
  counter_pairs(14, 60, straddled);
  $display("%s: %0d of 360 counter reads were taken after the low word wrapped", test_name,
           straddled);
  soft_check(straddled > 30, "too few reads after a wrap to test the consistent read");

  // counter writes in cycles with events: the model adds that cycle's events to the reading
  for (int i = 0; i < 40; i++) begin
    bit error;
    apb_write(event_lo_addr(14), 32'h1000 * i, error);
    apb_write(event_lo_addr(15), 32'h1000 * i, error);
    tick($urandom_range(10));
  end
  background = 0;
  wait_idle();
  end_check();
  wait_quiet();
  compare_counters("after counter writes under traffic");
endtask

// INTERRUPTS
task automatic expect_int_status(input logic [31:0] expected, input string what);
  /*verilator no_inline_task*/
  logic [31:0] data;
  bit error;
  apb_read(INT_STATUS_ADDR, data, error);
  soft_check(data == expected, $sformatf("%s: INT_STATUS %h, expected %h", what, data, expected));
endtask

task automatic test_interrupts();
  /*verilator no_inline_task*/
  result_t r;
  line_t x;
  bit error;
  logic [31:0] data;
  int waited;

  // counter_overflow: counter 14 wraps at the next tag access
  wait_quiet();
  write_counter(14, 64'hFFFF_FFFF_FFFF_FFFE);
  expect_int_status(0, "before the wrap");
  x = fresh_line();
  load(0, x, r);
  wait_quiet();
  expect_int_status(32'h1 << INT_COUNTER_OVERFLOW, "after counter 14 wrapped");
  soft_check(!irq, "irq high with counter_overflow masked");

  // axi_write_error next to it
  x = fresh_line();
  u_mem.inject_write_error(x);
  store(2, x, r);
  clean(3, x, 0, r);
  waited = 0;
  do begin
    apb_read(INT_STATUS_ADDR, data, error);
    waited++;
  end while (!data[INT_AXI_WRITE_ERROR] && waited < 200);
  expect_int_status((32'h1 << INT_COUNTER_OVERFLOW) | (32'h1 << INT_AXI_WRITE_ERROR),
                    "after a BRESP error");
  tick(2);
  soft_check(!irq, "irq high with every source masked");

  // enables
  apb_write(INT_ENABLE_ADDR, 32'h1 << INT_COUNTER_OVERFLOW, error);
  tick(2);
  soft_check(irq, "irq low with counter_overflow set and enabled");
  apb_write(INT_ENABLE_ADDR, 32'h1 << INT_AXI_WRITE_ERROR, error);
  tick(2);
  soft_check(irq, "irq low with axi_write_error set and enabled");
  apb_write(INT_ENABLE_ADDR, 32'h1 << 0, error);
  tick(2);
  soft_check(!irq, "irq high with only an idle source enabled");

  // write-one-to-clear, one bit at a time
  apb_write(INT_ENABLE_ADDR, 32'h7F, error);
  apb_write(INT_STATUS_ADDR, 32'h0, error);
  expect_int_status((32'h1 << INT_COUNTER_OVERFLOW) | (32'h1 << INT_AXI_WRITE_ERROR),
                    "after writing zero");
  apb_write(INT_STATUS_ADDR, 32'h1 << INT_COUNTER_OVERFLOW, error);
  expect_int_status(32'h1 << INT_AXI_WRITE_ERROR, "after clearing counter_overflow");
  tick(2);
  soft_check(irq, "irq low with axi_write_error still set and enabled");
  apb_write(INT_STATUS_ADDR, 32'h1 << INT_AXI_WRITE_ERROR, error);
  expect_int_status(0, "after clearing axi_write_error");
  tick(2);
  soft_check(!irq, "irq high after every source was cleared");

  // a second wrap sets counter_overflow again and raises irq at once
  write_counter(15, 64'hFFFF_FFFF_FFFF_FF00);
  x = fresh_line();
  load(1, x, r);
  wait_quiet();
  expect_int_status(32'h1 << INT_COUNTER_OVERFLOW, "after counter 15 wrapped");
  soft_check(irq, "irq low after counter 15 wrapped with the source enabled");
  apb_write(INT_STATUS_ADDR, 32'h7F, error);
  apb_write(INT_ENABLE_ADDR, 32'h0, error);
  tick(2);
  soft_check(!irq, "irq high at the end");
  end_check();
endtask
