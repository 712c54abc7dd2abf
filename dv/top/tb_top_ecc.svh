// SRAM, TAG AND FILTER ERRORS
// Rows are found through the SRAM models' registry and changed in place. Expected outcomes come
// from the Errors tables of the specification and from the reference model.
localparam int ECC_SET_W = $clog2(SETS_PER_BANK);
localparam int ECC_TAG_W = LINE_ADDR_W - BANK_W - ECC_SET_W;
localparam int ECC_TAG_ENTRY_W = ECC_TAG_W + SIG_INDEX_W;
localparam int ECC_TAG_CHECK_W = secded_check_w(ECC_TAG_ENTRY_W);
localparam int ECC_STATE_W = $bits(way_state_t);
localparam int ECC_STATE_CODE_W = ECC_STATE_W + secded_check_w(ECC_STATE_W);
localparam int ECC_WORD_CODE_W = WORD_W + secded_check_w(WORD_W);
localparam int ECC_SF_SET_W = ECC_SET_W - 2;
localparam int ECC_SF_TAG_W = LINE_ADDR_W - BANK_W - ECC_SF_SET_W;
localparam int ECC_SF_ENTRY_W = 2 + NUM_CORES + ECC_SF_TAG_W;
localparam int ECC_SF_CODE_W = ECC_SF_ENTRY_W + secded_check_w(ECC_SF_ENTRY_W);
localparam int ECC_SF_RAMS = 4;
localparam int ECC_ROW_RAMS = 4;

typedef bt_sram_inject_pkg::row_mask_t ecc_row_t;

// MODEL ACCESS
function automatic int bank_ram(input int bank, input string part);
  /*verilator no_inline_task*/
  return bt_sram_inject_pkg::find($sformatf("g_bank[%0d].", bank), part);
endfunction

function automatic int tag_ram(input int bank, input int way);
  /*verilator no_inline_task*/
  return bank_ram(bank, $sformatf(".u_pipe.u_arrays.g_tag[%0d].", way));
endfunction

function automatic int state_ram(input int bank, input int set);
  /*verilator no_inline_task*/
  return bank_ram(bank, $sformatf(".u_pipe.u_arrays.u_state.g_ram[%0d].", set % ECC_ROW_RAMS));
endfunction

function automatic int data_ram(input int bank, input int way);
  /*verilator no_inline_task*/
  return bank_ram(bank, $sformatf(".u_pipe.u_arrays.g_data[%0d].", way));
endfunction

function automatic int filter_ram(input int bank, input int sf_set);
  /*verilator no_inline_task*/
  return bank_ram(bank, $sformatf(".u_pipe.u_snoopf.u_rows.g_ram[%0d].", sf_set % ECC_SF_RAMS));
endfunction

task automatic wait_model(input int ram);
  /*verilator no_inline_task*/
  int waited;
  waited = 0;
  while (bt_sram_inject_pkg::pending(
      ram
  )) begin
    tick();
    waited++;
    if (waited > 1000)
      fail($sformatf("RAM %s did not take its test control", bt_sram_inject_pkg::instance_path[ram]
           ));
  end
endtask

task automatic peek_row(input int ram, input int row, output ecc_row_t data);
  /*verilator no_inline_task*/
  bt_sram_inject_pkg::peek(ram, row);
  wait_model(ram);
  data = bt_sram_inject_pkg::peek_data[ram];
endtask

task automatic flip_bits(input int ram, input int row, input int positions[$]);
  /*verilator no_inline_task*/
  ecc_row_t mask;
  mask = '0;
  foreach (positions[i]) mask[positions[i]] = ~mask[positions[i]];
  bt_sram_inject_pkg::flip_stored(ram, row, mask);
  wait_model(ram);
endtask

// The L2 way that holds a line: its way state is valid and its tag entry holds the line's tag.
task automatic find_way(input line_t line, output int way);
  /*verilator no_inline_task*/
  ecc_row_t states, entry;
  logic [ADDR_W-1:0] addr;
  int bank, set;
  addr = addr_of(line);
  bank = bank_of_line(line);
  set  = set_of_line(line);
  way  = -1;
  peek_row(state_ram(bank, set), set / ECC_ROW_RAMS, states);
  for (int w = 0; w < NUM_WAYS; w++) begin
    way_state_t state;
    state = way_state_t'(states[w*ECC_STATE_CODE_W+:ECC_STATE_W]);
    if (state.state == MESI_I) continue;
    peek_row(tag_ram(bank, w), set, entry);
    if (entry[ECC_TAG_ENTRY_W-1-:ECC_TAG_W] == addr[ADDR_W-1-:ECC_TAG_W]) way = w;
  end
  if (way < 0) fail($sformatf("line %h is in no way of bank %0d set %0d", line, bank, set));
endtask

// The filter way of a line: a valid entry with the line's filter tag.
task automatic find_filter_way(input line_t line, output int way);
  /*verilator no_inline_task*/
  ecc_row_t row;
  logic [ECC_SF_ENTRY_W-1:0] entry;
  int bank, sf_set;
  bank = bank_of_line(line);
  sf_set = sf_set_of_line(line);
  way = -1;
  peek_row(filter_ram(bank, sf_set), sf_set / ECC_SF_RAMS, row);
  for (int w = 0; w < SF_WAYS; w++) begin
    entry = row[w*ECC_SF_CODE_W+:ECC_SF_ENTRY_W];
    if (entry[ECC_SF_ENTRY_W-1] && entry[ECC_SF_TAG_W-1:0] == line[LINE_ADDR_W-1-:ECC_SF_TAG_W])
      way = w;
  end
  if (way < 0) fail($sformatf("line %h has no filter entry in bank %0d", line, bank));
endtask

// Bit positions are counted within one code word, data bits first and check bits above them.
task automatic flip_data_word(input line_t line, input int way, input int word,
                              input int positions[$]);
  /*verilator no_inline_task*/
  int shifted[$];
  foreach (positions[i]) shifted.push_back(word * ECC_WORD_CODE_W + positions[i]);
  flip_bits(data_ram(bank_of_line(line), way), set_of_line(line), shifted);
endtask

task automatic flip_tag(input line_t line, input int way, input int positions[$]);
  /*verilator no_inline_task*/
  flip_bits(tag_ram(bank_of_line(line), way), set_of_line(line), positions);
endtask

task automatic flip_state(input line_t line, input int way, input int positions[$]);
  /*verilator no_inline_task*/
  int shifted[$];
  int set;
  set = set_of_line(line);
  foreach (positions[i]) shifted.push_back(way * ECC_STATE_CODE_W + positions[i]);
  flip_bits(state_ram(bank_of_line(line), set), set / ECC_ROW_RAMS, shifted);
endtask

task automatic flip_filter(input line_t line, input int way, input int positions[$]);
  /*verilator no_inline_task*/
  int shifted[$];
  int sf_set;
  sf_set = sf_set_of_line(line);
  foreach (positions[i]) shifted.push_back(way * ECC_SF_CODE_W + positions[i]);
  flip_bits(filter_ram(bank_of_line(line), sf_set), sf_set / ECC_SF_RAMS, shifted);
endtask

// LINES
// A clean SRAM line that no L1 holds: the ReadUnique fill goes to SRAM, the WriteBack makes it
// dirty and CleanShared writes it to memory.
task automatic setup_clean_sram(input line_t line);
  /*verilator no_inline_task*/
  result_t r;
  store(0, line, r);
  evict(0, line, r);
  clean(1, line, 0, r);
  wait_quiet();
endtask

task automatic setup_dirty_sram(input line_t line);
  /*verilator no_inline_task*/
  result_t r;
  store(0, line, r);
  evict(0, line, r);
  wait_quiet();
endtask

// A dirty line that is dropped is lost, so its latest value is memory's again.
function automatic void lose_line(input line_t line);
  /*verilator no_inline_task*/
  set_value(line, memory_value(line));
endfunction

// CHECKS
typedef logic [31:0] ecc_counts_t[PROBE_COUNTERS];

task automatic expect_counts(input ecc_counts_t earlier, input int corrected,
                             input int uncorrectable, input int misses, input string what);
  /*verilator no_inline_task*/
  ecc_counts_t later;
  read_counters_lo(later);
  soft_check(
      later[12] - earlier[12] == 32'(corrected) &&
             later[13] - earlier[13] == 32'(uncorrectable) && later[4] - earlier[4] == 32'(misses),
      $sformatf(
      "%s: counters 12, 13 and 4 moved by %0d, %0d and %0d, expected %0d, %0d and %0d",
      what,
      later[12] - earlier[12],
      later[13] - earlier[13],
      later[4] - earlier[4],
      corrected,
      uncorrectable,
      misses
      ));
endtask

// The first report since the last clear. A way or count below zero is not checked.
task automatic expect_report(input string what, input line_t line, input err_type_e kind,
                             input err_store_e storage, input int way, input int count);
  /*verilator no_inline_task*/
  err_log_t log;
  logic [ADDR_W-1:0] addr;
  addr = addr_of(line);
  wait_idle();
  tick(400);
  read_log(log);
  soft_check(
      log.info[0] && log.info[2:1] == kind && log.info[5:3] == storage &&
                 log.info[11:10] == 2'(bank_of_line(
      line)), $sformatf(
      "%s: ERR_INFO %h, expected valid, type %0d, store %0d, bank %0d",
      what,
      log.info,
      kind,
      storage,
      bank_of_line(
          line
      )
      ));
  if (way >= 0) begin
    soft_check(int'(log.info[9:6]) == way, $sformatf(
               "%s: ERR_INFO way %0d, expected %0d", what, log.info[9:6], way));
  end
  soft_check(
      log.addr_lo[31:6] == addr[31:6] && log.addr_lo[5:0] == 0 &&
                 log.addr_hi == 32'(addr[ADDR_W-1:32]),
      $sformatf("%s: ERR_ADDR %h_%h, expected %h", what, log.addr_hi, log.addr_lo, addr));
  if (count >= 0) begin
    soft_check(log.count == 32'(count), $sformatf(
               "%s: ERR_COUNT %h, expected %h", what, log.count, count));
  end
endtask

task automatic ecc_start();
  /*verilator no_inline_task*/
  bit error;
  apb_write(INT_ENABLE_ADDR, 0, error);
  apb_write(INT_STATUS_ADDR, 32'h7F, error);
  bt_sram_inject_pkg::clear_all();
endtask

task automatic scrub_on(input int interval);
  /*verilator no_inline_task*/
  bit error;
  apb_write(SCRUB_INTERVAL_ADDR, 32'(interval), error);
  apb_write(CTRL_ADDR, 32'h4, error);
endtask

task automatic scrub_off();
  /*verilator no_inline_task*/
  bit error;
  apb_write(CTRL_ADDR, 32'h0, error);
  wait_quiet();
endtask

// SRAM DATA
task automatic test_ecc_sram();
  /*verilator no_inline_task*/
  ecc_counts_t earlier;
  line_t a, b, c, d, e, f;
  result_t r;
  bit risen, error;
  int way, reads, interval, timeout;
  if (!$value$plusargs("SCRUB_INTERVAL=%d", interval)) interval = 4;
  timeout = 4 * SETS_PER_BANK * NUM_WAYS * (interval + 4) + 20_000;
  ecc_start();

  // Patrol scrub first, while these are the only lines with errors.
  // correctable: rewritten, so a second flip in the same word leaves it correctable
  d = make_line(0, 4, 64'h71_0001);
  setup_clean_sram(d);
  find_way(d, way);
  clear_log();
  read_counters_lo(earlier);
  flip_data_word(d, way, 2, '{9});
  scrub_on(interval);
  wait_counter_rise(12, earlier[12], timeout, "scrub of a correctable SRAM word", risen);
  scrub_off();
  expect_counts(earlier, 1, 0, 0, "scrub of a correctable SRAM word");
  expect_report("scrub, correctable SRAM word", d, ERR_CORRECTED, ERR_STORE_SRAM_DATA, way, 0);
  read_counters_lo(earlier);
  flip_data_word(d, way, 2, '{50});
  load(1, d, r);
  expect_true(!r.poison, "line rewritten by the scrub returned poisoned");
  wait_quiet();
  expect_counts(earlier, 1, 0, 0, "second flip in a word the scrub rewrote");
  evict(1, d, r);
  clean(2, d, 1, r);

  // uncorrectable, clean: invalidated, the next read is a miss that returns memory's data
  e = make_line(1, 9, 64'h71_0002);
  setup_clean_sram(e);
  find_way(e, way);
  clear_log();
  read_counters_lo(earlier);
  flip_data_word(e, way, 5, '{3, 44});
  scrub_on(interval);
  wait_counter_rise(13, earlier[13], timeout, "scrub of an uncorrectable clean SRAM line", risen);
  scrub_off();
  expect_counts(earlier, 0, 1, 0, "scrub of an uncorrectable clean SRAM line");
  expect_report("scrub, uncorrectable clean SRAM line", e, ERR_UNCORRECTABLE, ERR_STORE_SRAM_DATA,
                way, 0);
  read_counters_lo(earlier);
  load(2, e, r);
  expect_true(!r.poison, "clean SRAM line dropped by the scrub returned poisoned");
  wait_quiet();
  expect_counts(earlier, 0, 0, 1, "read after the scrub dropped a clean SRAM line");
  evict(2, e, r);

  // uncorrectable, dirty: poisoned, and its write-back carries WUSER poison
  f = make_line(2, 11, 64'h71_0003);
  setup_dirty_sram(f);
  find_way(f, way);
  clear_log();
  read_counters_lo(earlier);
  flip_data_word(f, way, 7, '{0, 63});
  scrub_on(interval);
  wait_counter_rise(13, earlier[13], timeout, "scrub of an uncorrectable dirty SRAM line", risen);
  scrub_off();
  expect_report("scrub, uncorrectable dirty SRAM line", f, ERR_UNCORRECTABLE, ERR_STORE_SRAM_DATA,
                way, -1);
  poisoned[f] = 1;
  load(3, f, r);
  soft_check(r.poison, "dirty SRAM line poisoned by the scrub returned without poison");
  evict(3, f, r);
  clean(0, f, 1, r);
  wait_quiet();
  soft_check(memory_poison.exists(f) && memory_poison[f],
             "write-back of an SRAM line poisoned by the scrub without WUSER poison");

  // Demand reads, with the scrub off.
  // correctable: right data, counter 12, the log and ecc_corrected
  a = make_line(1, 5, 64'h72_0001);
  setup_clean_sram(a);
  find_way(a, way);
  apb_write(INT_STATUS_ADDR, 32'h7F, error);
  clear_log();
  read_counters_lo(earlier);
  reads = u_mem.reads_done;
  flip_data_word(a, way, 3, '{17});
  load(2, a, r);
  expect_result(r, RSP_DATA, GRANT_E, "read of an SRAM line with a correctable error");
  expect_true(!r.poison, "correctable SRAM error returned poisoned");
  wait_quiet();
  soft_check(u_mem.reads_done == reads, "correctable SRAM error read memory");
  expect_counts(earlier, 1, 0, 0, "demand read, correctable SRAM word");
  expect_report("demand read, correctable SRAM word", a, ERR_CORRECTED, ERR_STORE_SRAM_DATA, way,
                0);
  interrupt_cycle(INT_ECC_CORRECTED, "correctable SRAM word");
  evict(2, a, r);
  clean(3, a, 1, r);

  // uncorrectable, clean: dropped and read again from memory, not counted as a miss
  b = make_line(2, 6, 64'h72_0002);
  setup_clean_sram(b);
  find_way(b, way);
  clear_log();
  read_counters_lo(earlier);
  reads = u_mem.reads_done;
  flip_data_word(b, way, 1, '{20, 21});
  load(3, b, r);
  expect_result(r, RSP_DATA, GRANT_E, "read of a clean SRAM line with an uncorrectable error");
  expect_true(!r.poison, "clean SRAM line with an uncorrectable error returned poisoned");
  wait_quiet();
  soft_check(u_mem.reads_done - reads == 1, $sformatf(
             "clean SRAM line with an uncorrectable error read %0d times from memory, expected 1",
             u_mem.reads_done - reads
             ));
  expect_counts(earlier, 0, 1, 0, "demand read, uncorrectable clean SRAM line");
  expect_report("demand read, uncorrectable clean SRAM line", b, ERR_UNCORRECTABLE,
                ERR_STORE_SRAM_DATA, way, 0);
  interrupt_cycle(INT_ECC_UNCORRECTABLE, "uncorrectable SRAM word");
  evict(3, b, r);

  // uncorrectable, dirty: poison on every data response and WUSER poison on the write-back
  c = make_line(3, 7, 64'h72_0003);
  setup_dirty_sram(c);
  find_way(c, way);
  clear_log();
  flip_data_word(c, way, 6, '{30, 70});
  poisoned[c] = 1;
  load(1, c, r);
  soft_check(r.poison, "dirty SRAM line with an uncorrectable error returned without poison");
  load(2, c, r);
  soft_check(r.poison, "second read of a poisoned SRAM line returned without poison");
  expect_report("demand read, uncorrectable dirty SRAM line", c, ERR_UNCORRECTABLE,
                ERR_STORE_SRAM_DATA, way, -1);
  evict(1, c, r);
  evict(2, c, r);
  clean(3, c, 1, r);
  wait_quiet();
  soft_check(memory_poison.exists(c) && memory_poison[c],
             "write-back of a poisoned SRAM line without WUSER poison");
  apb_write(INT_STATUS_ADDR, 32'h7F, error);
  end_check();
endtask

// TAGS AND WAY STATES
task automatic test_ecc_tag();
  /*verilator no_inline_task*/
  ecc_counts_t earlier;
  line_t a, b, c, d;
  result_t r;
  logic [31:0] status;
  bit error;
  int way, reads;
  ecc_start();

  // single-bit tag error on a clean MRAM line: a hit with the right data
  a = make_line(1, 3, 64'h73_0001);
  setup_clean_mram(a);
  find_way(a, way);
  clear_log();
  read_counters_lo(earlier);
  reads = u_mem.reads_done;
  flip_tag(a, way, '{ECC_TAG_ENTRY_W - 3});
  load(1, a, r);
  expect_result(r, RSP_DATA, GRANT_E, "hit with a correctable tag error");
  wait_quiet();
  soft_check(u_mem.reads_done == reads, "correctable tag error read memory");
  expect_counts(earlier, 1, 0, 0, "correctable tag error");
  expect_report("correctable tag error", a, ERR_CORRECTED, ERR_STORE_TAG, way, 0);
  interrupt_cycle(INT_ECC_CORRECTED, "correctable tag error");
  evict(1, a, r);

  // single-bit way-state error on a dirty SRAM line: a hit with the dirty data
  b = make_line(2, 4, 64'h73_0002);
  setup_dirty_sram(b);
  find_way(b, way);
  clear_log();
  read_counters_lo(earlier);
  reads = u_mem.reads_done;
  flip_state(b, way, '{8});
  load(2, b, r);
  expect_result(r, RSP_DATA, GRANT_E, "hit with a correctable way-state error");
  wait_quiet();
  soft_check(u_mem.reads_done == reads, "correctable way-state error read memory");
  expect_counts(earlier, 1, 0, 0, "correctable way-state error");
  evict(2, b, r);
  clean(3, b, 1, r);
  wait_quiet();
  soft_check(memory_value(b) == current(b),
             "dirty line with a corrected way-state error was not written back by CleanInvalid");

  // uncorrectable tag on a dirty SRAM line: the way is dropped and its data lost
  c = make_line(3, 5, 64'h73_0003);
  setup_dirty_sram(c);
  find_way(c, way);
  apb_write(INT_STATUS_ADDR, 32'h7F, error);
  clear_log();
  read_counters_lo(earlier);
  reads = u_mem.reads_done;
  flip_tag(c, way, '{2, 11});
  lose_line(c);
  load(0, c, r);
  expect_result(r, RSP_DATA, GRANT_E, "read after an uncorrectable tag");
  expect_true(!r.poison, "read after an uncorrectable tag returned poisoned");
  wait_quiet();
  soft_check(
      u_mem.reads_done - reads == 1, $sformatf(
      "read after an uncorrectable tag read memory %0d times, expected 1", u_mem.reads_done - reads
      ));
  expect_counts(earlier, 0, 1, 1, "uncorrectable tag");
  expect_report("uncorrectable tag", make_line(3, 5, 0), ERR_FATAL, ERR_STORE_TAG, way, 0);
  interrupt_cycle(INT_ECC_FATAL, "uncorrectable tag");
  evict(0, c, r);

  // uncorrectable way state of a dirty MRAM line: dropped and lost as well
  d = make_line(0, 6, 64'h73_0004);
  setup_dirty_mram(d);
  find_way(d, way);
  clear_log();
  read_counters_lo(earlier);
  reads = u_mem.reads_done;
  flip_state(d, way, '{0, 6});
  lose_line(d);
  load(3, d, r);
  expect_result(r, RSP_DATA, GRANT_E, "read after an uncorrectable way state");
  wait_quiet();
  soft_check(u_mem.reads_done - reads == 1, $sformatf(
             "read after an uncorrectable way state read memory %0d times, expected 1",
             u_mem.reads_done - reads
             ));
  expect_counts(earlier, 0, 1, 1, "uncorrectable way state");
  expect_report("uncorrectable way state", make_line(0, 6, 0), ERR_FATAL, ERR_STORE_TAG, -1, 0);
  apb_read(INT_STATUS_ADDR, status, error);
  soft_check(status[INT_ECC_FATAL], "INT_STATUS.ecc_fatal not set by an uncorrectable way state");
  apb_write(INT_STATUS_ADDR, 32'h7F, error);
  evict(3, d, r);
  end_check();
endtask

// SNOOP FILTER
task automatic test_ecc_filter();
  /*verilator no_inline_task*/
  ecc_counts_t earlier;
  line_t a, b;
  result_t r;
  bit error;
  int way, snoops;
  ecc_start();

  // single-bit error: the holder is still found and snooped
  a = make_line(2, 1, 64'h74_0001);
  load(0, a, r);
  wait_quiet();
  find_filter_way(a, way);
  clear_log();
  read_counters_lo(earlier);
  flip_filter(a, way, '{4});
  snoops = snoops_of(0, a);
  store(1, a, r);
  expect_result(r, RSP_DATA, GRANT_E, "ReadUnique with a correctable filter entry");
  expect_true(snoops_of(0, a) == snoops + 1, "holder not snooped after a correctable filter error");
  expect_state(0, a, MESI_I, "holder after the ReadUnique");
  wait_quiet();
  expect_counts(earlier, 1, 0, 0, "correctable filter entry");
  expect_report("correctable filter entry", a, ERR_CORRECTED, ERR_STORE_SNOOP, -1, 0);
  interrupt_cycle(INT_ECC_CORRECTED, "correctable filter entry");
  evict(1, a, r);

  // uncorrectable entry of a line held in M: the holder is no longer listed, so its WriteBack
  // is dropped and the dirty data is lost
  b = make_line(3, 2, 64'h74_0002);
  store(0, b, r);
  wait_quiet();
  find_filter_way(b, way);
  clear_log();
  read_counters_lo(earlier);
  flip_filter(b, way, '{1, 12});
  lose_line(b);
  evict(0, b, r);
  expect_result(r, RSP_ACK, GRANT_I, "WriteBack of a holder whose entry was dropped");
  snoops = snoops_of(0, b);
  load(1, b, r);
  expect_result(r, RSP_DATA, GRANT_E, "read after the entry was dropped");
  expect_true(snoops_of(0, b) == snoops, "dropped holder snooped");
  wait_quiet();
  expect_counts(earlier, 0, 1, 0, "uncorrectable filter entry");
  expect_report("uncorrectable filter entry", make_line(3, 2, 0), ERR_FATAL, ERR_STORE_SNOOP, -1,
                0);
  interrupt_cycle(INT_ECC_FATAL, "uncorrectable filter entry");
  evict(1, b, r);
  apb_write(INT_STATUS_ADDR, 32'h7F, error);
  end_check();
endtask

// SYNDROMES
// The expected syndrome is worked out here from the flipped positions. A SECDED data bit i has
// the i-th odd-weight column of weight three or more (by weight, then value) and check bit j
// the column 1 << j. The MRAM report holds {parity, S3[4:0], S1} of the line's BCH code over
// GF(2^10) with x^10 + x^3 + 1, where check bits 0-19 are code positions 0-19, data bit i is
// position 20 + i and check bit 20 is the overall parity.
function automatic int unsigned secded_column(input int data_w, input int index);
  /*verilator no_inline_task*/
  int check_w, count;
  check_w = secded_check_w(data_w);
  count   = 0;
  for (int weight = 3; weight <= check_w; weight += 2) begin
    for (int value = 0; value < (1 << check_w); value++) begin
      if ($countones(value) == weight) begin
        if (count == index) return value;
        count++;
      end
    end
  end
  fail($sformatf("no SECDED column %0d for %0d data bits", index, data_w));
  return 0;
endfunction

function automatic logic [15:0] secded_syndrome(input int data_w, input int positions[$]);
  /*verilator no_inline_task*/
  logic [15:0] syndrome;
  syndrome = '0;
  foreach (positions[i]) begin
    if (positions[i] < data_w) syndrome ^= 16'(secded_column(data_w, positions[i]));
    else syndrome ^= 16'(1) << (positions[i] - data_w);
  end
  return syndrome;
endfunction

function automatic logic [9:0] alpha_power(input int exponent);
  /*verilator no_inline_task*/
  logic [10:0] value;
  value = 11'd1;
  for (int i = 0; i < exponent % 1023; i++) begin
    value = value << 1;
    if (value[10]) value ^= 11'h409;
  end
  return value[9:0];
endfunction

// Positions are bits of the stored MRAM row: data 0-511, then check bits 0-20.
function automatic logic [15:0] bch_syndrome(input int positions[$]);
  /*verilator no_inline_task*/
  logic [9:0] s1, s3;
  logic parity;
  s1 = '0;
  s3 = '0;
  parity = 0;
  foreach (positions[i]) begin
    int code;
    parity = !parity;
    if (positions[i] == LINE_W + 20) continue;
    code = positions[i] < LINE_W ? positions[i] + 20 : positions[i] - LINE_W;
    s1 ^= alpha_power(code);
    s3 ^= alpha_power(3 * code);
  end
  return {parity, s3[4:0], s1};
endfunction

task automatic expect_syndrome(input string what, input logic [15:0] expected);
  /*verilator no_inline_task*/
  err_log_t log;
  read_log(log);
  soft_check(log.info[31:16] == expected, $sformatf(
             "%s: ERR_INFO syndrome %h, expected %h", what, log.info[31:16], expected));
endtask

task automatic flip_mram_way(input line_t line, input int way, input int positions[$]);
  /*verilator no_inline_task*/
  logic [MRAM_ROW_W-1:0] mask;
  int bank, set;
  bank = bank_of_line(line);
  set  = set_of_line(line);
  mask = '0;
  foreach (positions[i]) mask[positions[i]] = ~mask[positions[i]];
  bt_mram_inject_pkg::flip_stored(bank * 8 + set % 4, (set / 4) * MRAM_WAYS + way - SRAM_WAYS,
                                  mask);
  tick(3);
endtask

task automatic syndrome_case_sram(input line_t line, input int first_word, input int first[$],
                                  input int second_word, input int second[$], input err_type_e kind,
                                  input int expected_word);
  /*verilator no_inline_task*/
  result_t r;
  int way;
  string what;
  what = $sformatf("SRAM words %0d and %0d", first_word, second_word);
  setup_clean_sram(line);
  find_way(line, way);
  clear_log();
  flip_data_word(line, way, first_word, first);
  if (second.size() != 0) flip_data_word(line, way, second_word, second);
  load(2, line, r);
  expect_report(what, line, kind, ERR_STORE_SRAM_DATA, way, -1);
  if (expected_word == first_word) expect_syndrome(what, secded_syndrome(WORD_W, first));
  else expect_syndrome(what, secded_syndrome(WORD_W, second));
  evict(2, line, r);
endtask

task automatic test_ecc_syndrome();
  /*verilator no_inline_task*/
  line_t x;
  result_t r;
  bit error;
  int way, positions[$];
  ecc_start();

  // SRAM data: one word, and the uncorrectable word named over a corrected one
  syndrome_case_sram(make_line(0, 1, 64'h75_0001), 4, '{33}, 0, '{}, ERR_CORRECTED, 4);
  syndrome_case_sram(make_line(1, 2, 64'h75_0002), 2, '{5, 66}, 0, '{}, ERR_UNCORRECTABLE, 2);
  syndrome_case_sram(make_line(2, 3, 64'h75_0003), 1, '{7}, 3, '{12, 40}, ERR_UNCORRECTABLE, 3);

  // tag entries
  x = make_line(3, 4, 64'h75_0004);
  setup_clean_mram(x);
  find_way(x, way);
  clear_log();
  positions = '{ECC_TAG_ENTRY_W - 1};
  flip_tag(x, way, positions);
  load(1, x, r);
  expect_report("corrected tag", x, ERR_CORRECTED, ERR_STORE_TAG, way, -1);
  expect_syndrome("corrected tag", secded_syndrome(ECC_TAG_ENTRY_W, positions));
  evict(1, x, r);
  x = make_line(3, 12, 64'h75_0005);
  setup_clean_mram(x);
  find_way(x, way);
  clear_log();
  positions = '{0, ECC_TAG_ENTRY_W + 1};
  flip_tag(x, way, positions);
  load(1, x, r);
  expect_report("uncorrectable tag", make_line(3, 12, 0), ERR_FATAL, ERR_STORE_TAG, way, -1);
  expect_syndrome("uncorrectable tag", secded_syndrome(ECC_TAG_ENTRY_W, positions));
  evict(1, x, r);

  // way states, which name their way and the set
  x = make_line(0, 5, 64'h75_0006);
  setup_dirty_sram(x);
  find_way(x, way);
  clear_log();
  positions = '{ECC_STATE_W + 2};
  flip_state(x, way, positions);
  load(3, x, r);
  expect_report("corrected way state", make_line(0, 5, 0), ERR_CORRECTED, ERR_STORE_TAG, way, -1);
  expect_syndrome("corrected way state", secded_syndrome(ECC_STATE_W, positions));
  evict(3, x, r);
  x = make_line(0, 13, 64'h75_0007);
  setup_dirty_sram(x);
  find_way(x, way);
  clear_log();
  positions = '{3, 9};
  flip_state(x, way, positions);
  lose_line(x);
  load(3, x, r);
  expect_report("uncorrectable way state", make_line(0, 13, 0), ERR_FATAL, ERR_STORE_TAG, way, -1);
  expect_syndrome("uncorrectable way state", secded_syndrome(ECC_STATE_W, positions));
  evict(3, x, r);

  // filter entries, which name their filter way
  x = make_line(1, 6, 64'h75_0008);
  load(0, x, r);
  wait_quiet();
  find_filter_way(x, way);
  clear_log();
  positions = '{ECC_SF_ENTRY_W + 3};
  flip_filter(x, way, positions);
  load(1, x, r);
  expect_report("corrected filter entry", x, ERR_CORRECTED, ERR_STORE_SNOOP, way, -1);
  expect_syndrome("corrected filter entry", secded_syndrome(ECC_SF_ENTRY_W, positions));
  evict(0, x, r);
  evict(1, x, r);
  x = make_line(1, 7, 64'h75_0009);
  load(0, x, r);
  wait_quiet();
  find_filter_way(x, way);
  clear_log();
  positions = '{2, 20};
  flip_filter(x, way, positions);
  evict(0, x, r);
  expect_report("uncorrectable filter entry", make_line(1, 7, 0), ERR_FATAL, ERR_STORE_SNOOP, way,
                -1);
  expect_syndrome("uncorrectable filter entry", secded_syndrome(ECC_SF_ENTRY_W, positions));

  // MRAM data: one, two and three flipped bits of the line's own row
  for (int count = 1; count <= 3; count++) begin
    string what;
    what = $sformatf("MRAM line with %0d flipped bits", count);
    x = make_line(2, 6 + count, 64'h75_0010 + 64'(count));
    setup_clean_mram(x);
    find_way(x, way);
    clear_log();
    positions = '{100};
    if (count > 1) positions.push_back(LINE_W + 7);
    if (count > 2) positions.push_back(LINE_W + 20);
    flip_mram_way(x, way, positions);
    load(2, x, r);
    expect_report(what, x, count < 3 ? ERR_CORRECTED : ERR_UNCORRECTABLE, ERR_STORE_MRAM_DATA, way,
                  -1);
    expect_syndrome(what, bch_syndrome(positions));
    evict(2, x, r);
  end
  apb_write(INT_STATUS_ADDR, 32'h7F, error);
  end_check();
endtask
