// MAINTENANCE
localparam logic [11:0] MAINT_CMD_ADDR = 12'h060;
localparam logic [11:0] MAINT_ADDR_LO_ADDR = 12'h064;
localparam logic [11:0] MAINT_ADDR_HI_ADDR = 12'h068;
localparam logic [11:0] ERR_ADDR_LO_ADDR = 12'h090;
localparam logic [11:0] ERR_ADDR_HI_ADDR = 12'h094;
localparam logic [11:0] ERR_COUNT_ADDR = 12'h09C;
localparam int INT_ECC_CORRECTED = 0;
localparam int INT_ECC_FATAL = 2;
localparam int INT_MAINT_DONE = 5;
localparam int MAINT_TIMEOUT = 60_000;

bit maint_busy_seen;

// Write MAINT_ADDR and start the operation, then poll MAINT_CMD.start and STATUS.maint_busy
// until both read zero. Returns 0 when the operation did not finish within the time-out.
task automatic maint_run(input maint_op_e op, input bit flush_all, input logic [31:0] addr_lo,
                         input logic [31:0] addr_hi, input string what, output bit finished);
  /*verilator no_inline_task*/
  bit error;
  apb_write(MAINT_ADDR_LO_ADDR, addr_lo, error);
  apb_write(MAINT_ADDR_HI_ADDR, addr_hi, error);
  apb_write(MAINT_CMD_ADDR, 32'h8000_0000 | (32'(flush_all) << 3) | 32'(op), error);
  maint_wait(what, finished);
endtask

task automatic maint_wait(input string what, output bit finished);
  /*verilator no_inline_task*/
  logic [31:0] command, status;
  bit error;
  longint started;
  started = cycle;
  finished = 0;
  while (cycle - started < MAINT_TIMEOUT) begin
    apb_read(MAINT_CMD_ADDR, command, error);
    apb_read(STATUS_ADDR, status, error);
    if (command[31] || status[2]) maint_busy_seen = 1;
    if (!command[31] && !status[2] && cycle - started > 8) begin
      finished = 1;
      break;
    end
  end
  soft_check(finished, $sformatf("%s: still busy %0d cycles after the start", what, MAINT_TIMEOUT));
endtask

function automatic logic [31:0] set_way_lo(input line_t line, input int way);
  /*verilator no_inline_task*/
  return 32'(set_of_line(line)) | (32'(way) << 16);
endfunction

function automatic logic [31:0] set_way_hi(input line_t line);
  /*verilator no_inline_task*/
  return 32'(bank_of_line(line)) << 8;
endfunction

// The line's way is not visible at the ports, so the operation goes to every way of its set.
task automatic maint_set(input maint_op_e op, input line_t line, input string what,
                         output bit finished);
  /*verilator no_inline_task*/
  bit done;
  finished = 1;
  for (int way = 0; way < NUM_WAYS; way++) begin
    maint_run(op, 0, set_way_lo(line, way), set_way_hi(line), $sformatf("%s way %0d", what, way),
              done);
    finished &= done;
  end
endtask

task automatic maint_addr(input maint_op_e op, input line_t line, input string what,
                          output bit finished);
  /*verilator no_inline_task*/
  logic [ADDR_W-1:0] addr;
  addr = addr_of(line);
  maint_run(op, 0, addr[31:0], 32'(addr[ADDR_W-1:32]), what, finished);
endtask

// A dirty L2 copy that no L1 holds: ReadUnique, store, WriteBack
task automatic make_dirty(input line_t line);
  /*verilator no_inline_task*/
  result_t r;
  store(0, line, r);
  evict(0, line, r);
  wait_quiet();
endtask

task automatic expect_memory_latest(input line_t line, input string what);
  /*verilator no_inline_task*/
  soft_check(memory_value(line) == current(line), $sformatf(
             "%s: memory of line %h is not the latest value", what, line));
endtask

task automatic test_maint();
  /*verilator no_inline_task*/
  logic [31:0] start_counts[PROBE_COUNTERS], end_counts[PROBE_COUNTERS];
  logic [31:0] data;
  line_t x, y, z, w, v, p;
  logic [ADDR_W-1:0] p_addr;
  result_t r;
  bit done, error;
  int snoops_before;
  int stale, checked;

  apb_write(INT_ENABLE_ADDR, 0, error);
  apb_write(INT_STATUS_ADDR, 32'h7F, error);

  // clean by set/way: memory gets the data, the line stays valid and clean
  x = fresh_line();
  make_dirty(x);
  soft_check(memory_value(x) != current(x), "dirty line already in memory before the clean");
  maint_busy_seen = 0;
  maint_set(MAINT_CLEAN_SET_WAY, x, "clean by set/way", done);
  soft_check(maint_busy_seen, "MAINT_CMD.start never read 1 during a clean with a write-back");
  expect_memory_latest(x, "clean by set/way");
  apb_read(INT_STATUS_ADDR, data, error);
  soft_check(data[INT_MAINT_DONE], "INT_STATUS.maint_done not set after a clean by set/way");
  soft_check(!irq, "irq high with maint_done masked");
  wait_quiet();
  read_counters_lo(start_counts);
  load(1, x, r);
  evict(1, x, r);
  maint_set(MAINT_CLEAN_SET_WAY, x, "second clean by set/way", done);
  wait_quiet();
  read_counters_lo(end_counts);
  soft_check(end_counts[4] == start_counts[4], "line missed after a clean by set/way");
  soft_check(end_counts[0] + end_counts[1] - start_counts[0] - start_counts[1] == 1,
             "read after a clean by set/way was not a hit");
  soft_check(end_counts[6] == start_counts[6], "a clean line was written to memory by the second clean");

  // maint_done: masked, enabled, cleared
  apb_write(INT_STATUS_ADDR, 32'h1 << INT_MAINT_DONE, error);
  expect_int_status(0, "after clearing maint_done");
  maint_set(MAINT_CLEAN_SET_WAY, x, "clean of a clean set", done);
  expect_int_status(32'h1 << INT_MAINT_DONE, "after a clean of a clean set");
  tick(2);
  soft_check(!irq, "irq high with maint_done masked");
  apb_write(INT_ENABLE_ADDR, 32'h1 << INT_MAINT_DONE, error);
  tick(2);
  soft_check(irq, "irq low with maint_done set and enabled");
  apb_write(INT_STATUS_ADDR, 32'h1 << INT_MAINT_DONE, error);
  expect_int_status(0, "after clearing maint_done with the source enabled");
  tick(2);
  soft_check(!irq, "irq high after maint_done was cleared");
  apb_write(INT_ENABLE_ADDR, 0, error);

  // clean-invalidate by set/way: memory gets the data, the next read misses
  y = fresh_line();
  make_dirty(y);
  maint_set(MAINT_CLEAN_INV_SET_WAY, y, "clean-invalidate by set/way", done);
  expect_memory_latest(y, "clean-invalidate by set/way");
  wait_quiet();
  read_counters_lo(start_counts);
  load(2, y, r);
  evict(2, y, r);
  wait_quiet();
  read_counters_lo(end_counts);
  soft_check(end_counts[4] - start_counts[4] == 1, "line still in the L2 after a clean-invalidate by set/way");

  // clean by address with the dirty copy in an L1: snooped as CleanShared is
  w = fresh_line();
  store(0, w, r);
  snoops_before = snoops_of(0, w);
  maint_addr(MAINT_CLEAN_ADDR, w, "clean by address", done);
  soft_check(snoops_of(0, w) == snoops_before + 1, "M holder not snooped by a clean by address");
  soft_check(state_of(0, w) == MESI_S, $sformatf(
             "M holder is %s after a clean by address, expected S", state_of(0, w).name()));
  expect_memory_latest(w, "clean by address");
  load(1, w, r);

  // clean-invalidate by address with two S holders and dirty data in the L2
  v = fresh_line();
  store(0, v, r);
  load(1, v, r);
  maint_addr(MAINT_CLEAN_INV_ADDR, v, "clean-invalidate by address", done);
  soft_check(state_of(0, v) == MESI_I && state_of(1, v) == MESI_I,
             "holders still hold the line after a clean-invalidate by address");
  expect_memory_latest(v, "clean-invalidate by address");
  load(2, v, r);

  // A MAINT_CMD write while busy is ignored: our reading, the specification gives no rule.
  // A clean-invalidate written while the clean of the same line waits for its write response
  // must not run, so the line is still in the L2 afterwards.
  p = fresh_line();
  make_dirty(p);
  maint_busy_seen = 0;
  p_addr = addr_of(p);
  apb_write(MAINT_ADDR_LO_ADDR, p_addr[31:0], error);
  apb_write(MAINT_ADDR_HI_ADDR, 32'(p_addr[ADDR_W-1:32]), error);
  apb_write(MAINT_CMD_ADDR, 32'h8000_0000 | 32'(MAINT_CLEAN_ADDR), error);
  apb_read(MAINT_CMD_ADDR, data, error);
  if (data[31]) begin
    apb_write(MAINT_CMD_ADDR, 32'h8000_0000 | 32'(MAINT_CLEAN_INV_ADDR), error);
    maint_wait("clean by address with a write while busy", done);
    expect_memory_latest(p, "clean by address with a write while busy");
    wait_quiet();
    read_counters_lo(start_counts);
    load(3, p, r);
    evict(3, p, r);
    wait_quiet();
    read_counters_lo(end_counts);
    soft_check(end_counts[4] == start_counts[4], "a clean-invalidate written while busy was run");
  end else begin
    soft_check(0, "MAINT_CMD.start read 0 right after a clean by address of a dirty line started");
  end

  // flush all after random traffic: memory holds the newest data of every line
  build_pool(1, 96);
  random_traffic(300);
  for (int c = 0; c < NUM_CORES; c++) void'(push_cmd(c, new_cmd(CMD_FLUSH, '0)));
  wait_quiet();
  maint_busy_seen = 0;
  maint_run(MAINT_CLEAN_INV_SET_WAY, 1, 0, 0, "flush all", done);
  soft_check(maint_busy_seen, "neither MAINT_CMD.start nor STATUS.maint_busy read 1 during a flush");
  stale = 0;
  checked = 0;
  foreach (touched[line]) begin
    if (poisoned.exists(line) || write_error_line.exists(line)) continue;
    checked++;
    if (memory_value(line) != current(line)) begin
      stale++;
      if (stale <= 4) $display("%s: line %h stale in memory after flush all", test_name, line);
    end
  end
  soft_check(stale == 0, $sformatf(
             "flush all: %0d of %0d lines hold an older value in memory", stale, checked));
  wait_quiet();
  read_counters_lo(start_counts);
  load(3, x, r);
  evict(3, x, r);
  wait_quiet();
  read_counters_lo(end_counts);
  soft_check(end_counts[4] - start_counts[4] == 1, "line still in the L2 after flush all");

  // invalidate by set/way discards dirty data, so the next read returns memory's older data.
  // The model is only told when the operation finished, because a wrong value ends the test.
  z = fresh_line();
  make_dirty(z);
  apb_write(INT_STATUS_ADDR, 32'h7F, error);
  maint_set(MAINT_INVALIDATE_SET_WAY, z, "invalidate by set/way", done);
  soft_check(memory_value(z) != current(z), "invalidate by set/way wrote the dirty data to memory");
  apb_read(INT_STATUS_ADDR, data, error);
  done &= data[INT_MAINT_DONE];
  if (done) begin
    set_value(z, memory_value(z));
    load(1, z, r);
  end else begin
    soft_check(0, "invalidate by set/way did not set maint_done, the read back is skipped");
  end
  end_check();
endtask

// DATA ERRORS AND THE LOG
// MRAM rows of a set: sub-array set % 4 of the bank, one row per way.
task automatic flip_mram_set(input line_t line, input int bits, input int first_bit);
  /*verilator no_inline_task*/
  logic [MRAM_ROW_W-1:0] mask;
  int bank, set, macro;
  bank  = bank_of_line(line);
  set   = set_of_line(line);
  macro = bank * 8 + set % 4;
  mask  = '0;
  for (int i = 0; i < bits; i++) mask[(first_bit+97*i)%LINE_W] = 1'b1;
  for (int way = 0; way < MRAM_WAYS; way++) begin
    bt_mram_inject_pkg::flip_stored(macro, (set / 4) * MRAM_WAYS + way, mask);
    tick(1);
  end
  tick(2);
endtask

// A clean line in MRAM that no L1 holds
task automatic setup_clean_mram(input line_t line);
  /*verilator no_inline_task*/
  result_t r;
  load(0, line, r);
  evict(0, line, r);
  wait_quiet();
endtask

// A dirty line in MRAM: the ReadShared fill goes to MRAM, the WriteBack hits it there
task automatic setup_dirty_mram(input line_t line);
  /*verilator no_inline_task*/
  result_t r;
  load(0, line, r);
  store(0, line, r);
  evict(0, line, r);
  wait_quiet();
endtask

typedef struct {
  logic [31:0] addr_lo;
  logic [31:0] addr_hi;
  logic [31:0] info;
  logic [31:0] count;
} err_log_t;

task automatic read_log(output err_log_t log);
  /*verilator no_inline_task*/
  bit error;
  apb_read(ERR_ADDR_LO_ADDR, log.addr_lo, error);
  apb_read(ERR_ADDR_HI_ADDR, log.addr_hi, error);
  apb_read(ERR_INFO_ADDR, log.info, error);
  apb_read(ERR_COUNT_ADDR, log.count, error);
endtask

// ERR_INFO: [0] valid, [2:1] type, [5:3] store, [9:6] way, [11:10] bank
// Every data error is counted in counter 12 or 13, so the log counts all of them since its clear
// but the first.
logic [31:0] log_base[2];

task automatic clear_log();
  /*verilator no_inline_task*/
  logic [31:0] values[PROBE_COUNTERS];
  bit error;
  wait_quiet();
  apb_write(ERR_COUNT_ADDR, 0, error);
  read_counters_lo(values);
  log_base[0] = values[12];
  log_base[1] = values[13];
endtask

task automatic expect_log(input line_t line, input err_type_e kind, input err_store_e storage,
                          input string what);
  /*verilator no_inline_task*/
  err_log_t log;
  logic [ADDR_W-1:0] addr;
  logic [31:0] values[PROBE_COUNTERS];
  logic [31:0] count;
  int way;
  addr = addr_of(line);

  // Scrub passes report tag reads all the time, so the block is never quiet while it runs.
  wait_idle();
  tick(400);
  read_counters_lo(values);
  count = values[12] - log_base[0] + values[13] - log_base[1];
  if (count != 0) count = count - 1;
  read_log(log);
  way = int'(log.info[9:6]);
  soft_check(log.info[0] && log.info[2:1] == kind && log.info[5:3] == storage &&
                 log.info[11:10] == 2'(bank_of_line(line)), $sformatf(
             "%s: ERR_INFO %h, expected valid, type %0d, store %0d, bank %0d",
             what,
             log.info,
             kind,
             storage,
             bank_of_line(line)
             ));
  if (storage == ERR_STORE_MRAM_DATA) begin
    soft_check(way >= SRAM_WAYS, $sformatf("%s: ERR_INFO way %0d is not an MRAM way", what, way));
  end
  soft_check(log.addr_lo[31:6] == addr[31:6] && log.addr_lo[5:0] == 0 &&
                 log.addr_hi == 32'(addr[ADDR_W-1:32]), $sformatf(
             "%s: ERR_ADDR %h_%h, expected the line %h", what, log.addr_hi, log.addr_lo, addr));
  soft_check(log.count == count, $sformatf(
             "%s: ERR_COUNT %h, expected %h", what, log.count, count));
endtask

// Each interrupt source: set, masked on irq, raised when enabled, cleared by writing one.
task automatic interrupt_cycle(input int source, input string what);
  /*verilator no_inline_task*/
  logic [31:0] data;
  bit error;
  apb_read(INT_STATUS_ADDR, data, error);
  soft_check(data[source], $sformatf("%s: INT_STATUS bit %0d not set", what, source));
  tick(2);
  soft_check(!irq, $sformatf("%s: irq high with every source masked", what));
  apb_write(INT_ENABLE_ADDR, 32'h7F & ~(32'h1 << source), error);
  tick(2);
  soft_check(!irq || (data & ~(32'h1 << source)) != 0, $sformatf(
             "%s: irq high with only other sources enabled", what));
  apb_write(INT_ENABLE_ADDR, 32'h1 << source, error);
  tick(2);
  soft_check(irq, $sformatf("%s: irq low with bit %0d set and enabled", what, source));
  apb_write(INT_STATUS_ADDR, 32'h1 << source, error);
  apb_read(INT_STATUS_ADDR, data, error);
  soft_check(!data[source], $sformatf("%s: INT_STATUS bit %0d not cleared by a one", what, source));
  tick(2);
  soft_check(!irq, $sformatf("%s: irq high after the source was cleared", what));
  apb_write(INT_ENABLE_ADDR, 0, error);
  apb_write(INT_STATUS_ADDR, 32'h7F, error);
endtask

task automatic test_errors();
  /*verilator no_inline_task*/
  logic [31:0] start_counts[PROBE_COUNTERS], end_counts[PROBE_COUNTERS];
  err_log_t log;
  line_t a, b, c, d;
  result_t r;
  bit error;
  int reads;

  apb_write(INT_ENABLE_ADDR, 0, error);
  apb_write(INT_STATUS_ADDR, 32'h7F, error);
  clear_log();
  read_log(log);
  soft_check(log.info == 0 && log.count == 0, "error log not empty at the start");

  // correctable MRAM error on a clean line: logged first
  a = make_line(1, 5, 64'h50_0001);
  setup_clean_mram(a);
  read_counters_lo(start_counts);
  flip_mram_set(a, 2, 17);
  load(1, a, r);
  expect_true(!r.poison, "correctable MRAM error returned poisoned");
  evict(1, a, r);
  wait_quiet();
  read_counters_lo(end_counts);
  soft_check(end_counts[12] - start_counts[12] >= 1 && end_counts[13] == start_counts[13], $sformatf(
             "correctable MRAM error: counters 12 and 13 moved by %0d and %0d",
             end_counts[12] - start_counts[12],
             end_counts[13] - start_counts[13]
             ));
  expect_log(a, ERR_CORRECTED, ERR_STORE_MRAM_DATA, "first error, correctable MRAM");
  interrupt_cycle(INT_ECC_CORRECTED, "ecc_corrected");

  // uncorrectable MRAM error on a clean line: refetched, counted after the first
  b = make_line(2, 6, 64'h50_0002);
  setup_clean_mram(b);
  read_counters_lo(start_counts);
  flip_mram_set(b, 3, 29);
  reads = u_mem.reads_done;
  load(1, b, r);
  expect_true(!r.poison, "clean line with an uncorrectable MRAM error returned poisoned");
  evict(1, b, r);
  wait_quiet();
  read_counters_lo(end_counts);
  soft_check(end_counts[13] - start_counts[13] >= 1, "uncorrectable MRAM error not counted in counter 13");
  soft_check(u_mem.reads_done - reads == 1, $sformatf(
             "clean line with an uncorrectable error read %0d times from memory, expected 1",
             u_mem.reads_done - reads));
  soft_check(end_counts[4] == start_counts[4], $sformatf(
             "refetch of a clean line counted %0d times in counter 4", end_counts[4] - start_counts[4]));
  expect_log(a, ERR_CORRECTED, ERR_STORE_MRAM_DATA, "second error");
  interrupt_cycle(INT_ECC_UNCORRECTABLE, "ecc_uncorrectable");

  // uncorrectable MRAM error on a dirty line: poison on the response and on WUSER
  c = make_line(3, 7, 64'h50_0003);
  setup_dirty_mram(c);
  flip_mram_set(c, 3, 41);
  poisoned[c] = 1;
  load(1, c, r);
  soft_check(r.poison, "dirty line with an uncorrectable MRAM error returned without poison");
  evict(1, c, r);
  clean(2, c, 1, r);
  wait_quiet();
  soft_check(memory_poison.exists(c) && memory_poison[c],
             "write-back of a poisoned line without WUSER poison");
  expect_log(a, ERR_CORRECTED, ERR_STORE_MRAM_DATA, "third error");

  // any write clears the log, and the next error is logged first
  clear_log();
  read_log(log);
  soft_check(log.info == 0 && log.count == 0 && log.addr_lo == 0 && log.addr_hi == 0, $sformatf(
             "log after a clearing write: ERR_INFO %h ERR_COUNT %h ERR_ADDR %h_%h",
             log.info,
             log.count,
             log.addr_hi,
             log.addr_lo
             ));
  d = make_line(0, 9, 64'h50_0004);
  setup_clean_mram(d);
  flip_mram_set(d, 3, 53);
  load(2, d, r);
  evict(2, d, r);
  wait_quiet();
  expect_log(d, ERR_UNCORRECTABLE, ERR_STORE_MRAM_DATA, "first error after the clear");
  apb_write(INT_STATUS_ADDR, 32'h7F, error);
  end_check();
endtask

// PATROL SCRUB
// Errors are injected into lines that nobody reads, and the scrub must find them.
task automatic wait_counter_rise(input int n, input logic [31:0] from, input int timeout,
                                 input string what, output bit risen);
  /*verilator no_inline_task*/
  logic [31:0] value;
  bit error;
  longint started;
  started = cycle;
  risen = 0;
  do begin
    tick(200);
    apb_read(event_lo_addr(n), value, error);
    if (value != from) risen = 1;
  end while (!risen && cycle - started < timeout);
  soft_check(risen, $sformatf("%s: counter %0d did not move within %0d cycles", what, n, timeout));
endtask

task automatic test_scrub();
  /*verilator no_inline_task*/
  logic [31:0] start_counts[PROBE_COUNTERS], end_counts[PROBE_COUNTERS];
  line_t a, b, c;
  result_t r;
  bit error, risen;
  int interval, timeout;
  if (!$value$plusargs("SCRUB_INTERVAL=%d", interval)) interval = 4;
  timeout = 4 * SETS_PER_BANK * NUM_WAYS * (interval + 4) + 20_000;

  a = make_line(1, 3, 64'h60_0001);
  b = make_line(2, 10, 64'h60_0002);
  c = make_line(3, 13, 64'h60_0003);
  setup_clean_mram(a);
  setup_clean_mram(b);
  setup_dirty_mram(c);
  apb_write(INT_STATUS_ADDR, 32'h7F, error);
  clear_log();
  apb_write(SCRUB_INTERVAL_ADDR, 32'(interval), error);
  apb_write(CTRL_ADDR, 32'h4, error);

  // correctable: found and rewritten, so two more flips leave the line correctable
  read_counters_lo(start_counts);
  flip_mram_set(a, 2, 11);
  wait_counter_rise(12, start_counts[12], timeout, "scrub of a correctable MRAM error", risen);
  expect_log(a, ERR_CORRECTED, ERR_STORE_MRAM_DATA, "scrub, correctable");
  apb_write(CTRL_ADDR, 32'h0, error);
  wait_quiet();
  read_counters_lo(start_counts);
  flip_mram_set(a, 2, 200);
  load(1, a, r);
  evict(1, a, r);
  wait_quiet();
  read_counters_lo(end_counts);
  soft_check(end_counts[13] == start_counts[13] && end_counts[4] == start_counts[4], $sformatf(
             "second pair of flips after a scrub: %0d uncorrectable, %0d misses; the line was not rewritten",
             end_counts[13] - start_counts[13],
             end_counts[4] - start_counts[4]
             ));
  apb_write(CTRL_ADDR, 32'h4, error);

  // uncorrectable on a clean line: invalidated, the next read fetches memory's data
  read_counters_lo(start_counts);
  flip_mram_set(b, 3, 23);
  wait_counter_rise(13, start_counts[13], timeout, "scrub of an uncorrectable clean line", risen);
  apb_write(CTRL_ADDR, 32'h0, error);
  wait_quiet();
  read_counters_lo(start_counts);
  load(2, b, r);
  expect_true(!r.poison, "clean line invalidated by the scrub returned poisoned");
  evict(2, b, r);
  wait_quiet();
  read_counters_lo(end_counts);
  soft_check(end_counts[4] - start_counts[4] == 1 && end_counts[13] == start_counts[13], $sformatf(
             "read after the scrub found an uncorrectable clean line: %0d misses, %0d uncorrectable",
             end_counts[4] - start_counts[4],
             end_counts[13] - start_counts[13]
             ));

  // uncorrectable on a dirty line: poisoned, and its write-back carries WUSER poison
  apb_write(CTRL_ADDR, 32'h4, error);
  read_counters_lo(start_counts);
  flip_mram_set(c, 3, 37);
  wait_counter_rise(13, start_counts[13], timeout, "scrub of an uncorrectable dirty line", risen);
  apb_write(CTRL_ADDR, 32'h0, error);
  wait_quiet();
  poisoned[c] = 1;
  load(1, c, r);
  soft_check(r.poison, "dirty line poisoned by the scrub returned without poison");
  evict(1, c, r);
  clean(2, c, 1, r);
  wait_quiet();
  soft_check(memory_poison.exists(c) && memory_poison[c],
             "write-back of a line poisoned by the scrub without WUSER poison");
  apb_write(INT_STATUS_ADDR, 32'h7F, error);
  end_check();
endtask

// LOG OVERFLOW
// Every read of an MRAM data macro gets one flipped bit while armed, so streaming MRAM hits
// produce a corrected error per line read, enough to fill the 16-bit count of the log.
bit arm_read_flips = 0;

always @(posedge clk) begin
  if (arm_read_flips) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int s = 0; s < MRAM_SUBARRAYS; s++) begin
        if (bt_mram_inject_pkg::flip_read_mask[b*8+s] == '0) begin
          bt_mram_inject_pkg::flip_read_mask[b*8+s] = MRAM_ROW_W'(1) << (37 + 64 * s);
        end
      end
    end
  end
end

// LOST REPORTS
// While armed, bank 0 gets a flipped bit on about every second read of tag way 0, on every read
// of its SRAM data ways and on every MRAM read. Four cores stream read hits to lines of bank 0
// in both regions, so one pass can find a tag error and an SRAM data error while an MRAM read of
// an earlier pass returns a third. That is more than the one report per cycle a bank can send,
// so its four-entry queue fills and reports are dropped. A dropped report must still count in
// ERR_COUNT and set ERR_COUNT.lost, so ERR_COUNT must equal the rise of counters 12 and 13 less
// the logged report.
bit arm_bank0_flips = 0;

always @(posedge clk) begin
  if (arm_bank0_flips) begin
    int tag;
    tag = array_tag_ram[0][0];
    if (bt_sram_inject_pkg::flip_read_mask[tag] == '0 && $urandom_range(1) == 0) begin
      bt_sram_inject_pkg::flip_next_read(tag, bt_sram_inject_pkg::row_mask_t'(1) << 2);
    end
    for (int w = 0; w < SRAM_WAYS; w++) begin
      if (bt_sram_inject_pkg::flip_read_mask[array_data_ram[0][w]] == '0) begin
        bt_sram_inject_pkg::flip_next_read(array_data_ram[0][w],
                                           bt_sram_inject_pkg::row_mask_t'(1) << 5);
      end
    end
    for (int s = 0; s < MRAM_SUBARRAYS; s++) begin
      if (bt_mram_inject_pkg::flip_read_mask[s] == '0) begin
        bt_mram_inject_pkg::flip_read_mask[s] = MRAM_ROW_W'(1) << (41 + 64 * s);
      end
    end
  end
end

task automatic lost_reports();
  /*verilator no_inline_task*/
  logic [31:0] counts[PROBE_COUNTERS];
  err_log_t log;
  longint errors;
  for (int c = 0; c < NUM_CORES; c++) begin
    stream_lines[c].delete();
    stream_next[c] = 0;
    for (int i = 0; i < 24; i++) begin
      line_t x;
      x = make_line(0, (c * 24 + i) % SETS_PER_BANK, 64'hA000 + 64'(c * 64 + i));
      stream_lines[c].push_back(x);
      void'(push_cmd(c, new_cmd((i % 2 == 0) ? CMD_LOAD : CMD_STORE, x)));
      void'(push_cmd(c, new_cmd(CMD_EVICT, x)));
    end
  end
  wait_quiet();
  clear_log();
  arm_bank0_flips = 1;
  stream(CMD_LOAD, 3000, 1);
  arm_bank0_flips = 0;
  wait_idle();
  tick(20);
  bt_sram_inject_pkg::clear_all();
  for (int s = 0; s < MRAM_SUBARRAYS; s++) bt_mram_inject_pkg::flip_read_mask[s] = '0;
  wait_quiet();
  read_counters_lo(counts);
  read_log(log);
  errors = longint'(counts[12] - log_base[0]) + longint'(counts[13] - log_base[1]);
  $display("%s: lost-report burst in bank 0: %0d errors counted, ERR_COUNT %h, ERR_INFO %h",
           test_name, errors, log.count, log.info);
  soft_check(log.info[0] && errors > 1, $sformatf(
             "lost-report burst: %0d errors counted and ERR_INFO %h", errors, log.info));
  soft_check(!log.count[31] && longint'(log.count[15:0]) == errors - 1, $sformatf(
             "lost-report burst: ERR_COUNT %h, but counters 12 and 13 rose by %0d, so %0d reports are missing from the count",
             log.count,
             errors,
             errors - 1 - longint'(log.count[15:0])
             ));
  soft_check(log.count[30], $sformatf(
             "lost-report burst: ERR_COUNT.lost clear after %0d errors in bank 0 within 3,000 cycles of streaming",
             errors
             ));
  clear_log();
  read_log(log);
  soft_check(log.count == 0, $sformatf("ERR_COUNT %h after a clearing write", log.count));
endtask

task automatic test_err_overflow();
  /*verilator no_inline_task*/
  logic [31:0] counts[PROBE_COUNTERS];
  err_log_t log;
  bit error;
  longint started;
  lost_reports();
  build_stream_lines(128, 64'h4_0000);
  warm_stream_lines();
  clear_log();
  arm_read_flips = 1;
  started = cycle;
  do begin
    stream(CMD_LOAD, 2000, 1);
    read_counters_lo(counts);
  end while (counts[12] - log_base[0] < 32'h1_0004 && cycle - started < 2_000_000);
  arm_read_flips = 0;
  wait_quiet();
  foreach (bt_mram_inject_pkg::flip_read_mask[i]) bt_mram_inject_pkg::flip_read_mask[i] = '0;
  read_counters_lo(counts);
  read_log(log);
  $display("%s: %0d corrected and %0d uncorrectable errors since the clear, ERR_COUNT %h",
           test_name, counts[12] - log_base[0], counts[13] - log_base[1], log.count);
  soft_check(counts[12] - log_base[0] >= 32'h1_0002, "too few errors to overflow the log");
  soft_check(log.count[31], "ERR_COUNT.overflow not set after more than 65,536 errors");
  soft_check(log.info[0], "ERR_INFO not valid after the errors");
  apb_write(ERR_COUNT_ADDR, 0, error);
  read_log(log);
  soft_check(log.count == 0 && log.info == 0, $sformatf(
             "log after a clearing write: ERR_COUNT %h ERR_INFO %h", log.count, log.info));
  end_check();
endtask
