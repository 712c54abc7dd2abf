// POWER REGISTERS
localparam logic [11:0] RETRY_LIMIT_ADDR = 12'h014;
localparam logic [11:0] PAIR_GATE_ADDR = 12'h070;
localparam logic [11:0] PAIR_STATUS_ADDR = 12'h074;
localparam int STATUS_RESTORED = 1;
localparam int STATUS_PWR_BUSY = 3;
localparam int INT_RESTORE_ERROR = 4;
localparam int EVENT_SRAM_READ_HITS = 0;
localparam int EVENT_SRAM_WRITE_HITS = 2;

// TAG-SHADOW LAYOUT
// Record and word sizes follow the specification. The shadow sub-arrays are MRAM model instances
// 32 and up, four per bank, and every test checks that the checkpoint wrote all of them.
localparam int ShadowSetW = $clog2(SETS_PER_BANK);
localparam int ShadowEntryW = LINE_ADDR_W - BANK_W - ShadowSetW + 4;
localparam int ShadowRecordW = (MRAM_WAYS * ShadowEntryW + 48 <= 384) ? 384 : 512;
localparam int ShadowWords = SETS_PER_BANK * ShadowRecordW / LINE_W;
localparam int ShadowValidityRow = ShadowWords / MRAM_SUBARRAYS;
localparam int ShadowMacroBase = 32;

function automatic int shadow_macro(input int bank, input int word);
  /*verilator no_inline_task*/
  return ShadowMacroBase + bank * MRAM_SUBARRAYS + word % MRAM_SUBARRAYS;
endfunction

function automatic int shadow_first_set(input int word);
  /*verilator no_inline_task*/
  return word * LINE_W / ShadowRecordW;
endfunction

function automatic int shadow_last_set(input int word);
  /*verilator no_inline_task*/
  return (word * LINE_W + LINE_W - 1) / ShadowRecordW;
endfunction

function automatic longint shadow_writes(input int bank);
  /*verilator no_inline_task*/
  longint total;
  total = 0;
  for (int s = 0; s < MRAM_SUBARRAYS; s++) total += bt_mram_inject_pkg::writes_done[shadow_macro(bank, s)];
  return total;
endfunction

function automatic longint shadow_writes_all();
  /*verilator no_inline_task*/
  longint total;
  total = 0;
  for (int b = 0; b < NUM_BANKS; b++) total += shadow_writes(b);
  return total;
endfunction

// Validity records sit in sub-arrays 0 and 1 only.
function automatic longint validity_writes(input int bank);
  /*verilator no_inline_task*/
  return bt_mram_inject_pkg::writes_done[shadow_macro(bank, 0)] +
      bt_mram_inject_pkg::writes_done[shadow_macro(bank, 1)];
endfunction

// PORT MONITORS
longint last_write_response = -1;
int unsigned reads_issued = 0;
int unsigned writes_issued = 0;

always @(posedge clk) begin
  if (rst_n && m_axi_bvalid && m_axi_bready) last_write_response <= cycle;
  if (rst_n && m_axi_arvalid && m_axi_arready) reads_issued <= reads_issued + 1;
  if (rst_n && m_axi_awvalid && m_axi_awready) writes_issued <= writes_issued + 1;
end

// HELPERS
task automatic flush_cores();
  /*verilator no_inline_task*/
  for (int c = 0; c < NUM_CORES; c++) void'(push_cmd(c, new_cmd(CMD_FLUSH, '0)));
  wait_idle();
endtask

task automatic read_status_bit(input logic [11:0] addr, input int bit_index, output bit value);
  /*verilator no_inline_task*/
  logic [31:0] data;
  bit error;
  apb_read(addr, data, error);
  soft_check(!error, $sformatf("pslverr on a read of %h", addr));
  value = data[bit_index];
endtask

task automatic wait_pwr_idle(input int timeout = 100_000);
  /*verilator no_inline_task*/
  bit busy;
  int waited;
  waited = 0;
  do begin
    read_status_bit(STATUS_ADDR, STATUS_PWR_BUSY, busy);
    tick(4);
    waited += 8;
  end while (busy && waited < timeout);
  soft_check(!busy, $sformatf("STATUS.pwr_busy still high after %0d cycles", waited));
endtask

// Answer must be accept. Returns the cycles from the request.
task automatic power_down_accept(input string what, output int cycles);
  /*verilator no_inline_task*/
  pwr_outcome_e outcome;
  longint shadow_before;
  shadow_before = shadow_writes_all();
  u_pwr.request(120_000, outcome, cycles);
  soft_check(outcome == PWR_ACCEPT, $sformatf(
             "%s: power-down answered %s after %0d cycles", what, outcome.name(), cycles));
  $display("%s: %s, power-down answered %s after %0d cycles", test_name, what, outcome.name(),
           cycles);
  for (int b = 0; b < NUM_BANKS; b++) begin
    for (int s = 0; s < MRAM_SUBARRAYS; s++) begin
      soft_check(bt_mram_inject_pkg::writes_done[shadow_macro(b, s)] > 0, $sformatf(
                 "%s: shadow model instance %0d was never written", what, shadow_macro(b, s)));
    end
  end
  soft_check(shadow_writes_all() - shadow_before >= NUM_BANKS * (ShadowWords + 2), $sformatf(
             "%s: %0d shadow writes, fewer than a checkpoint of every bank",
             what,
             shadow_writes_all() - shadow_before
             ));
endtask

// Power is cut with the request high, and comes back with reset. The reference keeps the line
// values when a restore is expected and forgets them otherwise.
task automatic power_cycle(input bit restore_expected, input int hold = 8);
  /*verilator no_inline_task*/
  u_pwr.cut();
  rst_n <= 0;
  tick(hold);
  for (int c = 0; c < NUM_CORES; c++) cmd_q[c].delete();
  if (restore_expected) power_wake();
  else reset_all();
  rst_n <= 1;
  tick();
endtask

task automatic expect_restored(input bit expected, input string what);
  /*verilator no_inline_task*/
  bit status;
  soft_check(l2_restored == expected, $sformatf(
             "%s: l2_restored %0d with l2_ready, expected %0d", what, l2_restored, expected));
  read_status_bit(STATUS_ADDR, STATUS_RESTORED, status);
  soft_check(status == expected, $sformatf(
             "%s: STATUS.l2_restored %0d, expected %0d", what, status, expected));
endtask

task automatic expect_restore_error(input bit expected, input string what);
  /*verilator no_inline_task*/
  bit status;
  bit error;
  read_status_bit(INT_STATUS_ADDR, INT_RESTORE_ERROR, status);
  soft_check(status == expected, $sformatf(
             "%s: INT_STATUS.restore_error %0d, expected %0d", what, status, expected));
  apb_write(INT_STATUS_ADDR, 32'(1) << INT_RESTORE_ERROR, error);
endtask

// LINE SETUP
// Static placement fills MRAM on a read miss and SRAM on a write miss. A store to a line held E
// and the WriteBack that follows leave the line dirty in whichever way it was filled into.
task automatic make_dirty_mram(input int core, input line_t line);
  /*verilator no_inline_task*/
  result_t r;
  load(core, line, r);
  store(core, line, r);
  evict(core, line, r);
endtask

task automatic make_dirty_sram(input int core, input line_t line);
  /*verilator no_inline_task*/
  result_t r;
  store(core, line, r);
  evict(core, line, r);
endtask

task automatic make_clean_mram(input int core, input line_t line);
  /*verilator no_inline_task*/
  result_t r;
  load(core, line, r);
  evict(core, line, r);
endtask

line_t power_lines[$];

// Core b sets up the lines of bank b, so the four banks fill in parallel. Every set in the list
// gets a dirty MRAM line, a clean MRAM line and a dirty SRAM line.
task automatic populate_bank(input int bank, input int sets[$], input longint tag_base);
  /*verilator no_inline_task*/
  foreach (sets[i]) begin
    line_t dirty_mram, clean_mram, dirty_sram;
    dirty_mram = make_line(bank, sets[i], tag_base + 3 * i);
    clean_mram = make_line(bank, sets[i], tag_base + 3 * i + 1);
    dirty_sram = make_line(bank, sets[i], tag_base + 3 * i + 2);
    make_dirty_mram(bank, dirty_mram);
    make_clean_mram(bank, clean_mram);
    make_dirty_sram(bank, dirty_sram);
    power_lines.push_back(dirty_mram);
    power_lines.push_back(clean_mram);
    power_lines.push_back(dirty_sram);
  end
endtask

task automatic populate(input int sets[$], input longint tag_base);
  /*verilator no_inline_task*/
  fork
    populate_bank(0, sets, tag_base);
    populate_bank(1, sets, tag_base);
    populate_bank(2, sets, tag_base);
    populate_bank(3, sets, tag_base);
  join
endtask

// Rewrite every listed line, so that the L2 holds data newer than any earlier checkpoint.
task automatic rewrite_lines(input line_t lines[$]);
  /*verilator no_inline_task*/
  fork
    rewrite_part(lines, 0);
    rewrite_part(lines, 1);
    rewrite_part(lines, 2);
    rewrite_part(lines, 3);
  join
endtask

task automatic rewrite_part(input line_t lines[$], input int core);
  /*verilator no_inline_task*/
  foreach (lines[i]) if (i % NUM_CORES == core) make_dirty_mram(core, lines[i]);
endtask

// Every core reads its share of the lines, so the L1 models compare each with the reference.
task automatic read_lines(input line_t lines[$]);
  /*verilator no_inline_task*/
  foreach (lines[i]) begin
    int c;
    c = i % NUM_CORES;
    while (cmd_q[c].size() >= 4) tick();
    if (!poisoned.exists(lines[i])) void'(push_cmd(c, new_cmd(CMD_LOAD, lines[i])));
  end
  wait_idle();
endtask

function automatic void all_sets(ref int sets[$], input int step);
  /*verilator no_inline_task*/
  sets.delete();
  for (int s = 0; s < SETS_PER_BANK; s += step) sets.push_back(s);
endfunction

// 1. POWER-DOWN AND WAKE WITH TRAFFIC
task automatic test_power_wake();
  /*verilator no_inline_task*/
  longint validity_start[NUM_BANKS];
  int sets[$];
  int cycles;
  int unsigned newer;
  int ops;
  if (!$value$plusargs("OPS=%d", ops)) ops = 400;
  build_pool(SETS_PER_BANK <= 64, SETS_PER_BANK <= 64 ? 192 : 512);
  random_traffic(ops);
  all_sets(sets, SETS_PER_BANK <= 64 ? 1 : SETS_PER_BANK / 32);
  random_traffic(ops / 4);
  flush_cores();
  // Traffic after populate would let the dirty SRAM lines be demoted into MRAM as victims.
  populate(sets, 64'h300);

  power_down_accept("after traffic", cycles);
  newer = lines_newer_than_memory();
  $display("%s: %0d lines newer than memory at accept", test_name, newer);
  soft_check(newer > 0, "no dirty MRAM line at accept, so the restore would not be tested");
  foreach (power_lines[i]) begin
    if (i % 3 == 2) begin
      soft_check(memory_value(power_lines[i]) == current(power_lines[i]), $sformatf(
                 "dirty SRAM line %h not in memory at accept", power_lines[i]));
    end
  end

  foreach (validity_start[b]) validity_start[b] = validity_writes(b);
  power_cycle(1);
  wait_ready();
  $display("%s: l2_ready %0d cycles after the wake", test_name, cycle - reset_release_cycle);
  for (int b = 0; b < NUM_BANKS; b++) begin
    soft_check(validity_writes(b) > validity_start[b], $sformatf(
               "bank %0d: validity record not cleared by the time l2_ready rose", b));
  end
  expect_restored(1, "wake after a checkpoint");
  expect_restore_error(0, "wake after a clean checkpoint");

  // every line touched before, then more traffic over the same pool
  begin
    line_t lines[$];
    foreach (touched[line]) lines.push_back(line);
    read_lines(lines);
    $display("%s: %0d lines read back after the wake", test_name, lines.size());
  end
  random_traffic(ops / 2);

  // a second reset finds the cleared record and initializes
  flush_cores();
  power_cycle(0);
  wait_ready();
  expect_restored(0, "second reset without a checkpoint");
  read_lines(power_lines);
  random_traffic(ops / 4);
  end_check();
endtask

// 2. DENY IN EACH PHASE (review case R4)
typedef enum int {
  DENY_QUIESCE,
  DENY_CHECKPOINT,
  DENY_VALIDITY,
  DENY_AFTER_ACCEPT
} deny_phase_e;

// A bank has written its validity record with valid set once it has written every word and both
// records of this attempt.
longint bank_shadow_start[NUM_BANKS];

function automatic bit bank_checkpoint_done(input int bank);
  /*verilator no_inline_task*/
  return shadow_writes(bank) - bank_shadow_start[bank] >= ShadowWords + 2;
endfunction

task automatic deny_round(input deny_phase_e phase, input longint tag_base);
  /*verilator no_inline_task*/
  int sets[$];
  pwr_outcome_e outcome;
  int cycles;
  int seq;
  longint shadow_start;
  line_t lines[$];
  line_t probe;
  string what;
  what = phase.name();
  power_lines.delete();
  all_sets(sets, SETS_PER_BANK <= 64 ? 2 : SETS_PER_BANK / 16);
  populate(sets, tag_base);
  lines = power_lines;
  probe = make_line(1, 3, tag_base + 64'h100);
  shadow_start = shadow_writes_all();

  // the WriteBacks of populate are still in the MRAM write queues when the request rises
  if (phase != DENY_QUIESCE) flush_cores();
  u_pwr.raise();
  outcome = PWR_NONE;
  case (phase)
    DENY_QUIESCE: begin
      tick(3);
      seq = push_cmd(0, new_cmd(CMD_LOAD, probe));
      u_pwr.wait_answer(60_000, outcome, cycles);
      soft_check(shadow_writes_all() == shadow_start, $sformatf(
                 "%s: %0d shadow writes before the deny", what, shadow_writes_all() - shadow_start));
    end
    DENY_CHECKPOINT: begin
      cycles = 0;
      while (shadow_writes_all() - shadow_start < 3 * NUM_BANKS && !pwr_accept && !pwr_deny &&
             cycles < 100_000) begin
        tick();
        cycles++;
      end
      soft_check(!pwr_accept && !pwr_deny, $sformatf(
                 "%s: answered before the checkpoint was half written", what));
      seq = push_cmd(0, new_cmd(CMD_LOAD, probe));
      u_pwr.wait_answer(60_000, outcome, cycles);
    end
    DENY_VALIDITY: begin
      bit done;
      cycles = 0;
      done = 0;
      while (!done && !pwr_accept && !pwr_deny && cycles < 100_000) begin
        tick();
        cycles++;
        for (int b = 0; b < NUM_BANKS; b++) if (bank_checkpoint_done(b)) done = 1;
      end
      if (pwr_accept) begin
        $display("%s: %s: every bank finished in the same cycle, the request comes after accept",
                 test_name, what);
      end
      seq = push_cmd(0, new_cmd(CMD_LOAD, probe));
      if (!pwr_accept) u_pwr.wait_answer(60_000, outcome, cycles);
      else outcome = PWR_ACCEPT;
    end
    DENY_AFTER_ACCEPT: begin
      u_pwr.wait_answer(120_000, outcome, cycles);
      soft_check(outcome == PWR_ACCEPT, $sformatf("%s: answered %s", what, outcome.name()));
      tick(20);
      seq = push_cmd(0, new_cmd(CMD_LOAD, probe));
      tick(20);
      soft_check(pwr_accept && outcome == PWR_ACCEPT, $sformatf(
                 "%s: accept dropped while the request was high", what));
    end
    default: ;
  endcase
  if (phase != DENY_AFTER_ACCEPT && !(phase == DENY_VALIDITY && outcome == PWR_ACCEPT)) begin
    soft_check(outcome == PWR_DENY, $sformatf(
               "%s: a core request during the power-down was answered %s", what, outcome.name()));
  end
  $display("%s: %s: answered %s, %0d shadow writes, %0d AXI writes so far", test_name, what,
           outcome.name(), shadow_writes_all() - shadow_start, writes_issued);
  u_pwr.release_request();
  wait_idle();
  expect_result(results[0][seq], RSP_DATA, results[0][seq].grant,
                {what, ": request after the abort"});
  wait_pwr_idle();

  // newer data than the checkpoint, then a reset that must not restore
  rewrite_lines(lines);
  flush_cores();
  apply_reset();
  wait_ready();
  expect_restored(0, {what, ": reset after an aborted power-down"});
  read_lines(lines);
  flush_cores();
endtask

task automatic test_power_deny();
  /*verilator no_inline_task*/
  foreach (bank_shadow_start[b]) bank_shadow_start[b] = shadow_writes(b);
  deny_round(DENY_QUIESCE, 64'h1000);
  foreach (bank_shadow_start[b]) bank_shadow_start[b] = shadow_writes(b);
  deny_round(DENY_CHECKPOINT, 64'h2000);
  foreach (bank_shadow_start[b]) bank_shadow_start[b] = shadow_writes(b);
  deny_round(DENY_VALIDITY, 64'h3000);
  foreach (bank_shadow_start[b]) bank_shadow_start[b] = shadow_writes(b);
  deny_round(DENY_AFTER_ACCEPT, 64'h4000);
  build_pool(SETS_PER_BANK <= 64, 192);
  random_traffic(200);
  end_check();
endtask

// 3. TAG-SHADOW ERRORS (review case L3)
logic [LINE_W-1:0] shadow_delta;
logic [MRAM_CHECK_W-1:0] shadow_delta_check;

assign shadow_delta_check = bt_ref_bch_pkg::bch_check(shadow_delta);

function automatic logic [MRAM_ROW_W-1:0] random_flips(input int count);
  /*verilator no_inline_task*/
  logic [MRAM_ROW_W-1:0] mask;
  mask = '0;
  while ($countones(mask) < count) mask[$urandom_range(MRAM_ROW_W-1)] = 1'b1;
  return mask;
endfunction

task automatic lose_word(input int bank, input int word);
  /*verilator no_inline_task*/
  for (int s = shadow_first_set(word); s <= shadow_last_set(word); s++) lose_set(bank, s);
endtask

// Dirty MRAM lines of the sets in a word whose latest value is not in memory.
function automatic int dirty_in_word(input int bank, input int word);
  /*verilator no_inline_task*/
  int count;
  count = 0;
  foreach (power_lines[i]) begin
    int set;
    set = set_of_line(power_lines[i]);
    if (bank_of_line(power_lines[i]) == bank && set >= shadow_first_set(word) &&
        set <= shadow_last_set(word) && current(power_lines[i]) != memory_value(power_lines[i]))
      count++;
  end
  return count;
endfunction

task automatic test_power_shadow();
  /*verilator no_inline_task*/
  int sets[$];
  int cycles;
  int failing_word, flipped_word, crc_word;
  int retry_limit;
  longint fails_before;
  bit error;
  build_pool(SETS_PER_BANK <= 64, 192);
  random_traffic(200);
  power_lines.delete();
  all_sets(sets, SETS_PER_BANK <= 64 ? 1 : SETS_PER_BANK / 32);
  populate(sets, 64'h300);
  flush_cores();

  // every write of one shadow row of bank 3 fails verify
  retry_limit = 2;
  apb_write(RETRY_LIMIT_ADDR, 32'(retry_limit), error);
  failing_word = ShadowWords / 2 + 1;
  flipped_word = 5 % ShadowWords;
  crc_word = ShadowWords - 1;
  soft_check(dirty_in_word(3, failing_word) > 0, "no dirty MRAM line in the failing word");
  fails_before = bt_mram_inject_pkg::write_fails[shadow_macro(3, failing_word)];
  bt_mram_inject_pkg::fail_every_write(shadow_macro(3, failing_word),
                                       failing_word / MRAM_SUBARRAYS);
  power_down_accept("with a failing shadow word", cycles);
  bt_mram_inject_pkg::stop_row_failures(shadow_macro(3, failing_word));
  soft_check(
      bt_mram_inject_pkg::write_fails[shadow_macro(3, failing_word)] - fails_before ==
          retry_limit + 1, $sformatf(
      "failing word written %0d times, expected RETRY_LIMIT + 1 = %0d",
      bt_mram_inject_pkg::write_fails[shadow_macro(3, failing_word)] - fails_before,
      retry_limit + 1
      ));
  soft_check(dirty_in_word(3, failing_word) == 0, $sformatf(
             "%0d dirty MRAM lines of the failed word were not written back before accept",
             dirty_in_word(3, failing_word)));
  lose_word(3, failing_word);

  // correctable flips in bank 0 and in the validity records of bank 2
  for (int w = 0; w < 8 && w < ShadowWords; w++) begin
    bt_mram_inject_pkg::flip_stored(shadow_macro(0, w), w / MRAM_SUBARRAYS, random_flips(1 + w % 2));
    tick();
  end
  bt_mram_inject_pkg::flip_stored(shadow_macro(2, 0), ShadowValidityRow, random_flips(2));
  tick();
  bt_mram_inject_pkg::flip_stored(shadow_macro(2, 1), ShadowValidityRow, random_flips(1));
  tick();

  // three flips in one word of bank 1, and a change in another that keeps the code valid
  soft_check(dirty_in_word(1, flipped_word) > 0, "no dirty MRAM line in the flipped word");
  bt_mram_inject_pkg::flip_stored(shadow_macro(1, flipped_word), flipped_word / MRAM_SUBARRAYS,
                                  random_flips(3));
  lose_word(1, flipped_word);
  tick();
  shadow_delta = '0;
  shadow_delta[3] = 1'b1;
  shadow_delta[LINE_W-40] = 1'b1;
  tick();
  bt_mram_inject_pkg::flip_stored(shadow_macro(1, crc_word), crc_word / MRAM_SUBARRAYS,
                                  {shadow_delta_check, shadow_delta});
  lose_word(1, crc_word);
  tick();

  power_cycle(1);
  wait_ready();
  expect_restored(1, "wake with failed shadow words");
  interrupt_cycle(INT_RESTORE_ERROR, "wake with failed shadow words: restore_error");
  apb_write(RETRY_LIMIT_ADDR, 32'd3, error);
  begin
    line_t lines[$];
    foreach (touched[line]) lines.push_back(line);
    read_lines(lines);
  end
  random_traffic(200);
  end_check();
endtask

// 4. WAY-PAIR GATING UNDER TRAFFIC (review cases L1 and R5)
task automatic wait_pair_status(input logic [7:0] expected, input string what);
  /*verilator no_inline_task*/
  logic [31:0] data;
  bit error;
  int waited;
  waited = 0;
  do begin
    apb_read(PAIR_STATUS_ADDR, data, error);
    tick(10);
    waited += 14;
  end while (data[7:0] != expected && waited < 200_000);
  soft_check(data[7:0] == expected, $sformatf(
             "%s: PAIR_STATUS %h after %0d cycles, expected %h", what, data[7:0], waited, expected));
  $display("%s: %s: PAIR_STATUS %h after about %0d cycles", test_name, what, data[7:0], waited);
endtask

task automatic sram_hits(output logic [31:0] hits);
  /*verilator no_inline_task*/
  logic [31:0] reads, writes;
  bit error;
  apb_read(event_lo_addr(EVENT_SRAM_READ_HITS), reads, error);
  apb_read(event_lo_addr(EVENT_SRAM_WRITE_HITS), writes, error);
  hits = reads + writes;
endtask

task automatic test_power_pairs();
  /*verilator no_inline_task*/
  logic [31:0] hits_before, hits_after;
  int saved_latency;
  int ops;
  int fills_before;
  line_t reserved[$];
  bit error;
  if (!$value$plusargs("OPS=%d", ops)) ops = 600;
  build_pool(SETS_PER_BANK <= 64, 192);

  // pair 0 of every bank while traffic runs, with core 0 allowed only that pair (review case R5)
  apb_write(WAY_MASK_ADDR, 32'h0FFF_0003, error);
  background = 1;
  fork
    background_traffic();
  join_none
  tick(500);
  apb_write(PAIR_GATE_ADDR, 32'h55, error);
  wait_pair_status(8'h55, "pair 0 of every bank off under traffic");
  soft_check(sram_pair_pwr_en == 8'hAA, $sformatf(
             "sram_pair_pwr_en %b with pair 0 of every bank off", sram_pair_pwr_en));
  tick(2000);
  background = 0;
  wait_idle();

  // SRAM fills reserved before the request, landing after it, with every pair turned off
  saved_latency = u_mem.latency;
  u_mem.latency = 600;
  fills_before = reads_issued;
  for (int i = 0; i < 8; i++) begin
    line_t x;
    x = make_line(1, i % SETS_PER_BANK, 64'h5000 + i);
    reserved.push_back(x);
    void'(push_cmd(i % NUM_CORES, new_cmd(CMD_STORE, x)));
  end
  while (reads_issued - fills_before < 8) tick();
  apb_write(PAIR_GATE_ADDR, 32'hFF, error);
  wait_idle();
  u_mem.latency = saved_latency;
  background = 1;
  fork
    background_traffic();
  join_none
  wait_pair_status(8'hFF, "every pair off with fills in flight");
  soft_check(sram_pair_pwr_en == 8'h00, $sformatf(
             "sram_pair_pwr_en %b with every pair off", sram_pair_pwr_en));
  background = 0;
  wait_idle();

  // no line may hit in a pair that is off
  sram_hits(hits_before);
  random_traffic(ops);
  begin
    line_t lines[$];
    foreach (touched[line]) lines.push_back(line);
    read_lines(lines);
  end
  sram_hits(hits_after);
  soft_check(hits_after == hits_before, $sformatf(
             "%0d SRAM hits while every pair was off", hits_after - hits_before));

  // back on: the pairs take fills again
  apb_write(PAIR_GATE_ADDR, 32'h0, error);
  wait_pair_status(8'h00, "every pair on again");
  soft_check(sram_pair_pwr_en == 8'hFF, $sformatf(
             "sram_pair_pwr_en %b with every pair on", sram_pair_pwr_en));
  apb_write(WAY_MASK_ADDR, 32'h0FFF_000F, error);
  sram_hits(hits_before);
  random_traffic(ops);
  sram_hits(hits_after);
  $display("%s: %0d SRAM hits after the pairs came back", test_name, hits_after - hits_before);
  soft_check(hits_after != hits_before, "no SRAM hit after every pair was turned on again");
  read_lines(reserved);
  end_check();
endtask

// 5. RESET IN MID-CHECKPOINT AND IN MID-RESTORE
// A request waits at core 0 and must be taken in the first cycle of l2_ready.
task automatic reset_with_eager_request(input bit restore_expected, input int hold,
                                        input line_t probe, output int seq);
  /*verilator no_inline_task*/
  u_pwr.cut();
  rst_n <= 0;
  tick(hold);
  for (int c = 0; c < NUM_CORES; c++) cmd_q[c].delete();
  if (restore_expected) power_wake();
  else reset_all();
  eager_after_reset[0] = 1;
  seq = push_cmd(0, new_cmd(CMD_LOAD, probe));
  rst_n <= 1;
  do tick(); while (!l2_ready);
  soft_check(core_req_valid[0] && core_req_ready[0], $sformatf(
             "request presented in the first l2_ready cycle was not accepted (valid %0d)",
             core_req_valid[0]));
  eager_after_reset[0] = 0;
endtask

task automatic test_power_reset();
  /*verilator no_inline_task*/
  int late_offsets[3] = '{60, 30, 8};
  int sets[$];
  int cycles;
  int seq;
  int ready_after;
  longint start;
  longint validity_before[NUM_BANKS];
  line_t lines[$];
  line_t probe;
  build_pool(SETS_PER_BANK <= 64, 192);
  random_traffic(200);
  all_sets(sets, SETS_PER_BANK <= 64 ? 2 : SETS_PER_BANK / 16);

  // reset half way through the checkpoint: no restore
  power_lines.delete();
  populate(sets, 64'h300);
  flush_cores();
  start = shadow_writes_all();
  u_pwr.raise();
  cycles = 0;
  while (shadow_writes_all() - start < NUM_BANKS * (ShadowWords / 2) && !pwr_accept &&
         cycles < 100_000) begin
    tick();
    cycles++;
  end
  soft_check(!pwr_accept && !pwr_deny, "checkpoint answered before the reset");
  $display("%s: reset after %0d of %0d shadow writes", test_name, shadow_writes_all() - start,
           NUM_BANKS * (ShadowWords + 2));
  probe = power_lines[0];
  reset_with_eager_request(0, 8, probe, seq);
  expect_restored(0, "reset in mid-checkpoint");
  wait_idle();
  expect_result(results[0][seq], RSP_DATA, results[0][seq].grant, "first request after reset");
  read_lines(power_lines);

  // a complete checkpoint, then a reset early in the restore: it restores again
  power_lines.delete();
  populate(sets, 64'h400);
  flush_cores();
  power_down_accept("before the reset in mid-restore", cycles);
  power_cycle(1);
  wait_ready();
  ready_after = int'(cycle - reset_release_cycle);
  $display("%s: restore took %0d cycles", test_name, ready_after);
  expect_restored(1, "wake before the mid-restore resets");
  read_lines(power_lines);
  flush_cores();

  power_lines.delete();
  populate(sets, 64'h500);
  flush_cores();
  power_down_accept("before the early reset in mid-restore", cycles);
  power_cycle(1);
  start = shadow_writes_all();
  tick(ready_after / 3);
  soft_check(shadow_writes_all() == start, "shadow written in the first third of the restore");
  probe = power_lines[1];
  reset_with_eager_request(1, 4, probe, seq);
  expect_restored(1, "reset early in the restore");
  wait_idle();
  expect_result(results[0][seq], RSP_DATA, results[0][seq].grant, "first request after reset");
  foreach (touched[line]) lines.push_back(line);
  read_lines(lines);
  flush_cores();

  // resets a few cycles before the end of the restore, around the clear of the records: a bank
  // whose clear has verified initializes, the others restore again
  foreach (late_offsets[round]) begin
    int cleared;
    power_lines.delete();
    populate(sets, 64'h600 + 64'h100 * round);
    flush_cores();
    power_down_accept("before a late reset in mid-restore", cycles);
    power_cycle(1);
    foreach (validity_before[b]) validity_before[b] = validity_writes(b);
    tick(ready_after - late_offsets[round]);
    soft_check(!l2_ready, $sformatf(
               "l2_ready rose more than %0d cycles early", late_offsets[round]));
    probe = power_lines[2];
    u_pwr.cut();
    rst_n <= 0;
    tick(1);
    cleared = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (validity_writes(b) > validity_before[b]) begin
        lose_bank(b);
        cleared++;
      end
    end
    $display("%s: reset %0d cycles before the expected l2_ready, %0d banks had cleared",
             test_name, late_offsets[round], cleared);
    tick(3);
    reset_with_eager_request(1, 4, probe, seq);
    expect_restored(cleared < NUM_BANKS, "reset late in the restore");
    wait_idle();
    lines.delete();
    foreach (touched[line]) lines.push_back(line);
    read_lines(lines);
    flush_cores();
  end
  wait_idle();
  lines.delete();
  foreach (touched[line]) lines.push_back(line);
  read_lines(lines);
  random_traffic(200);
  end_check();
endtask

// 6. POWER-DOWN WITH EVERY MSHR BUSY WHILE SCRUB FINDS AN UNCORRECTABLE ERROR
task automatic test_power_mshr_scrub();
  /*verilator no_inline_task*/
  line_t victim;
  line_t misses[$];
  pwr_outcome_e outcome;
  int cycles, saved_latency, bank, set, macro, first_row;
  logic [MRAM_ROW_W-1:0] mask;
  logic [31:0] int_status, err_info;
  bit error;
  result_t r;
  build_pool(SETS_PER_BANK <= 64, 192);
  random_traffic(200);
  flush_cores();

  // one clean MRAM line with three flips in every MRAM row of its set, read by nobody
  victim = make_line(2, SETS_PER_BANK - 1, 64'h7000);
  make_clean_mram(0, victim);
  tick(400);
  bank = bank_of_line(victim);
  set = set_of_line(victim);
  macro = bank * 8 + set % 4;
  first_row = (set / 4) * MRAM_WAYS;
  mask = '0;
  mask[3] = 1'b1;
  mask[100] = 1'b1;
  mask[300] = 1'b1;
  for (int way = 0; way < MRAM_WAYS; way++) begin
    bt_mram_inject_pkg::flip_stored(macro, first_row + way, mask);
    tick();
  end
  apb_write(SCRUB_INTERVAL_ADDR, 32'd8, error);
  apb_write(CTRL_ADDR, 32'h4, error);

  // two misses per core and bank fill all 32 MSHRs behind a slow memory
  saved_latency = u_mem.latency;
  u_mem.latency = 3000;
  for (int c = 0; c < NUM_CORES; c++) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int k = 0; k < MSHRS / NUM_CORES; k++) begin
        line_t x;
        x = make_line(b, (c * 3 + k) % (SETS_PER_BANK - 1), 64'h7100 + 16 * c + k);
        misses.push_back(x);
        void'(push_cmd(c, new_cmd(CMD_LOAD, x)));
      end
    end
  end
  cycles = 0;
  while ((cmd_q[0].size() + cmd_q[1].size() + cmd_q[2].size() + cmd_q[3].size() != 0 ||
          core_req_valid != 0) && cycles < 20_000) begin
    tick();
    cycles++;
  end
  tick(20);
  u_pwr.request(60_000, outcome, cycles);
  $display("%s: power-down with every MSHR busy answered %s after %0d cycles", test_name,
           outcome.name(), cycles);
  soft_check(outcome == PWR_DENY, $sformatf(
             "power-down with misses that fill the cores answered %s, expected deny",
             outcome.name()));
  u_pwr.release_request();
  wait_idle();
  u_mem.latency = saved_latency;

  // scrub has had time to pass the set
  tick(SETS_PER_BANK * NUM_WAYS * 8 + 2000);
  apb_read(INT_STATUS_ADDR, int_status, error);
  apb_read(ERR_INFO_ADDR, err_info, error);
  apb_write(CTRL_ADDR, 32'h0, error);

  flush_cores();
  power_down_accept("after the misses", cycles);
  power_cycle(1);
  wait_ready();
  expect_restored(1, "wake after the scrub");
  begin
    line_t lines[$];
    foreach (touched[line]) lines.push_back(line);
    lines.push_back(victim);
    read_lines(lines);
  end
  end_check();

  // last, because scrub is checked here
  soft_check(int_status[INT_ECC_UNCORRECTABLE], $sformatf(
             "scrub: INT_STATUS %h, ecc_uncorrectable not set by the patrol scrub", int_status));
  soft_check(err_info[0] && err_info[2:1] == 2'd1 && err_info[5:3] == 3'd3 &&
                 err_info[11:10] == 2'(bank), $sformatf(
             "scrub: ERR_INFO %h, expected a valid uncorrectable MRAM data error in bank %0d",
             err_info,
             bank
             ));
endtask

// 7. CHECKPOINT AND RESTORE TIMES
task automatic test_power_measure();
  /*verilator no_inline_task*/
  int sets[$];
  int cycles;
  longint accept_cycle, checkpoint_cycles, restore_cycles;
  int unsigned writes_before;
  build_pool(0, 512);
  random_traffic(300);
  power_lines.delete();
  all_sets(sets, SETS_PER_BANK <= 64 ? 1 : SETS_PER_BANK / 32);
  populate(sets, 64'h300);
  flush_cores();

  writes_before = writes_issued;
  power_down_accept("full size", cycles);
  accept_cycle = cycle;
  soft_check(writes_issued > writes_before, "no SRAM write-back in the power-down");
  checkpoint_cycles = accept_cycle - last_write_response;
  $display("POWER checkpoint_cycles %0d", checkpoint_cycles);
  $display("%s: %0d write-backs in the power-down, request to accept %0d cycles", test_name,
           writes_issued - writes_before, cycles);
  soft_check(checkpoint_cycles <= 32_000, $sformatf(
             "checkpoint %0d cycles after the last SRAM write-back, target 32,000",
             checkpoint_cycles));

  power_cycle(1);
  wait_ready();
  restore_cycles = cycle - reset_release_cycle;
  $display("POWER restore_cycles %0d", restore_cycles);
  soft_check(restore_cycles <= 8_000, $sformatf(
             "restore %0d cycles from reset to l2_ready, target 8,000", restore_cycles));
  expect_restored(1, "full-size wake");
  read_lines(power_lines);
  end_check();
endtask
