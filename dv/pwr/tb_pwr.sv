// Unit testbench of bt_pwr with four bank models on gated clocks.
module tb_pwr
  import bt_pkg::*;
  import bt_tb_pkg::*;
  import bt_mram_inject_pkg::*;
#(
    parameter int SETS = 1024
);

  localparam int SetW = $clog2(SETS);
  localparam int TagW = LINE_ADDR_W - BANK_W - SetW;
  localparam int EntryW = TagW + 4;
  // record width and shadow layout as doc/interface.rst gives them
  localparam int RecordW = MRAM_WAYS * EntryW + 48 <= 384 ? 384 : 512;
  localparam int Words = SETS * RecordW / LINE_W;
  localparam int ValidityRow = Words / MRAM_SUBARRAYS;
  localparam int ShadowBase = 32;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  logic   test_mode = 1'b0;
  longint now = 0;

  always #1 clk = !clk;
  always @(posedge clk) now <= now + 1;

  bt_tb_watchdog #(.MAX_CYCLES(400_000)) u_watchdog (.clk(clk));

  // DEVICE
  pwr_cfg_t                                           cfg;
  logic     [                     2:0]                retry_limit;
  logic                                               maint_busy = 1'b0;
  logic                                               pwr_busy;
  logic                                               restore_error;
  logic                                               l2_restored;
  logic     [NUM_BANKS*SRAM_PAIRS-1:0]                pair_status;
  logic                                               pwr_req = 1'b0;
  logic                                               pwr_accept;
  logic                                               pwr_deny;
  logic     [NUM_BANKS*SRAM_PAIRS-1:0]                sram_pair_pwr_en;
  logic     [           NUM_CORES-1:0]                core_req_valid = '0;
  logic     [           NUM_BANKS-1:0]                bank_req_valid = '0;
  logic     [           NUM_BANKS-1:0][NUM_CORES-1:0] bank_req_credit = '0;
  logic     [           NUM_BANKS-1:0]                bank_wake = '0;
  logic     [           NUM_BANKS-1:0]                event_pulse = '0;
  logic     [           NUM_BANKS-1:0]                bank_clock_en;
  logic     [           NUM_BANKS-1:0]                bank_clk;

  bt_pwr_if #(
      .SET_W(SetW),
      .TAG_W(TagW)
  ) pwr_if[NUM_BANKS] ();

  bt_pwr #(
      .SETS_PER_BANK(SETS)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .retry_limit     (retry_limit),
      .maint_busy      (maint_busy),
      .pwr_busy        (pwr_busy),
      .restore_error   (restore_error),
      .l2_restored     (l2_restored),
      .pair_status     (pair_status),
      .pwr_req         (pwr_req),
      .pwr_accept      (pwr_accept),
      .pwr_deny        (pwr_deny),
      .sram_pair_pwr_en(sram_pair_pwr_en),
      .core_req_valid  (core_req_valid),
      .bank_req_valid  (bank_req_valid),
      .bank_req_credit (bank_req_credit),
      .bank_wake       (bank_wake),
      .bank_clock_en   (bank_clock_en),
      .pwr_if          (pwr_if)
  );

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    bt_clock_gate u_gate (
        .clk_i        (clk),
        .enable_i     (bank_clock_en[b]),
        .test_enable_i(test_mode),
        .clk_o        (bank_clk[b])
    );

    tb_pwr_bank #(
        .BANK (b),
        .SETS (SETS),
        .SET_W(SetW),
        .TAG_W(TagW)
    ) u_bank (
        .clk        (bank_clk[b]),
        .rst_n      (rst_n),
        .now        (now),
        .event_pulse(event_pulse[b]),
        .pwr_if     (pwr_if[b])
    );
  end

  // BANK ACCESS
  // Hierarchical names need constant indices, so each helper lists the four banks.
  task automatic fill_all();
    g_bank[0].u_bank.fill_random();
    g_bank[1].u_bank.fill_random();
    g_bank[2].u_bank.fill_random();
    g_bank[3].u_bank.fill_random();
  endtask

  task automatic save_all();
    g_bank[0].u_bank.save_rows();
    g_bank[1].u_bank.save_rows();
    g_bank[2].u_bank.save_rows();
    g_bank[3].u_bank.save_rows();
  endtask

  bit lost[NUM_BANKS][SETS];
  int unsigned set_count = SETS;

  task automatic clear_lost();
    for (int b = 0; b < NUM_BANKS; b++) for (int s = 0; s < set_count; s++) lost[b][s] = 1'b0;
  endtask

  function automatic int unsigned compare_all(input bit none_saved);
    return g_bank[0].u_bank.compare_rows(lost[0], none_saved) + g_bank[1].u_bank.compare_rows(
        lost[1], none_saved) + g_bank[2].u_bank.compare_rows(lost[2], none_saved) +
        g_bank[3].u_bank.compare_rows(lost[3], none_saved);
  endfunction

  function automatic longint last_sram_write_back();
    longint last;
    last = g_bank[0].u_bank.last_sram_write_back;
    if (g_bank[1].u_bank.last_sram_write_back > last) last = g_bank[1].u_bank.last_sram_write_back;
    if (g_bank[2].u_bank.last_sram_write_back > last) last = g_bank[2].u_bank.last_sram_write_back;
    if (g_bank[3].u_bank.last_sram_write_back > last) last = g_bank[3].u_bank.last_sram_write_back;
    return last;
  endfunction

  function automatic int unsigned sram_left_all();
    return g_bank[0].u_bank.sram_left() + g_bank[1].u_bank.sram_left() +
        g_bank[2].u_bank.sram_left() + g_bank[3].u_bank.sram_left();
  endfunction

  function automatic int unsigned tag_writes_all();
    return g_bank[0].u_bank.tag_writes + g_bank[1].u_bank.tag_writes +
        g_bank[2].u_bank.tag_writes + g_bank[3].u_bank.tag_writes;
  endfunction

  function automatic logic [NUM_BANKS-1:0] restore_busy_all();
    return {
      pwr_if[3].restore_busy, pwr_if[2].restore_busy, pwr_if[1].restore_busy, pwr_if[0].restore_busy
    };
  endfunction

  function automatic logic [NUM_BANKS-1:0] quiesce_all();
    return {
      pwr_if[3].quiesce_req, pwr_if[2].quiesce_req, pwr_if[1].quiesce_req, pwr_if[0].quiesce_req
    };
  endfunction

  // restore_error pulses, one per lost set
  int unsigned restore_errors = 0;
  always @(posedge clk) if (rst_n && restore_error) restore_errors++;

  // SHADOW LAYOUT
  function automatic int first_set(input int word);
    return word * LINE_W / RecordW;
  endfunction

  function automatic int last_set(input int word);
    return (word * LINE_W + LINE_W - 1) / RecordW;
  endfunction

  function automatic int macro_of(input int bank, input int word);
    return ShadowBase + bank * MRAM_SUBARRAYS + word % MRAM_SUBARRAYS;
  endfunction

  // SEQUENCES
  task automatic tick(input int cycles = 1);
    repeat (cycles) @(posedge clk);
  endtask

  longint reset_release;
  longint restore_end;

  // Reset, then wait until every bank has left restore and finished its walk.
  // The power controller drops its request when it cuts the power.
  // The power controller drops its request when it cuts the power.
  task automatic reset_and_wake(input int hold = 8);
    rst_n   <= 1'b0;
    pwr_req <= 1'b0;
    pwr_req <= 1'b0;
    tick(hold);
    restore_errors = 0;
    rst_n <= 1'b1;
    reset_release = now + 1;
    tick(2);
    while (restore_busy_all() != '0) tick();
    restore_end = now;
    while (g_bank[0].u_bank.walk_left != 0) tick();
  endtask

  typedef enum {
    ANSWER_NONE,
    ANSWER_ACCEPT,
    ANSWER_DENY
  } answer_e;

  longint answer_time;
  int answer_cycles;

  task automatic request(output answer_e answer, input int timeout = 100_000);
    int cycles;
    answer = ANSWER_NONE;
    cycles = 0;
    pwr_req <= 1'b1;
    while (answer == ANSWER_NONE && cycles < timeout) begin
      tick();
      cycles++;
      if (pwr_accept) answer = ANSWER_ACCEPT;
      else if (pwr_deny) answer = ANSWER_DENY;
    end
    answer_time   = now;
    answer_cycles = cycles;
  endtask

  task automatic release_request();
    pwr_req <= 1'b0;
    tick();
    while (pwr_busy) tick();
  endtask

  // Power-down that must be accepted; returns the checkpoint time after the last SRAM write-back.
  task automatic power_down(output longint checkpoint_cycles);
    answer_e answer;
    request(answer);
    check(answer == ANSWER_ACCEPT, $sformatf("power-down answered %s", answer.name()));
    check(sram_left_all() == 0, $sformatf("%0d SRAM lines left after the drain", sram_left_all()));
    checkpoint_cycles = answer_time - last_sram_write_back();
  endtask

  // TESTS
  task automatic test_roundtrip();
    longint checkpoint_cycles;
    fill_all();
    save_all();
    clear_lost();
    power_down(checkpoint_cycles);
    $display("checkpoint: %0d cycles after the last SRAM write-back (target 32000)",
             checkpoint_cycles);
    check(checkpoint_cycles <= 32_000, "checkpoint within 32,000 cycles");
    // power off with the request still high, as the cluster does
    reset_and_wake();
    $display("restore: %0d cycles from reset to the end of restore (target 8000)",
             restore_end - reset_release);
    check(restore_end - reset_release <= 8_000, "restore within 8,000 cycles");
    check(compare_all(1'b0) == 0, "restored rows equal the rows at power-down");
    check(l2_restored, "l2_restored after a restore");
    check(restore_errors == 0, $sformatf("%0d restore errors", restore_errors));
    check(tag_writes_all() == NUM_BANKS * SETS, "one tag-row write per set");

    // the checkpoint was cleared, so the next reset initializes
    reset_and_wake();
    check(compare_all(1'b1) == 0, "second reset restores nothing");
    check(!l2_restored, "l2_restored low after a reset without a checkpoint");
  endtask

  // Words 0-7 of bank 0 get one or two flips, words of bank 1 three flips or a content change
  // that keeps the BCH code valid and so only the CRC can catch.
  bit [MRAM_ROW_W-1:0] code_mask;
  logic [LINE_W-1:0] delta;
  logic [MRAM_CHECK_W-1:0] delta_check;

  assign delta_check = bt_ref_bch_pkg::bch_check(delta);

  function automatic bit [MRAM_ROW_W-1:0] flips(input int count);
    bit [MRAM_ROW_W-1:0] mask;
    mask = '0;
    while ($countones(mask) < count) mask[$urandom_range(MRAM_ROW_W-1)] = 1'b1;
    return mask;
  endfunction

  task automatic mark_lost(input int bank, input int word);
    for (int s = first_set(word); s <= last_set(word); s++) lost[bank][s] = 1'b1;
  endtask

  task automatic test_flips();
    longint checkpoint_cycles;
    int unsigned expected_errors;
    int words[$];
    fill_all();
    save_all();
    clear_lost();
    power_down(checkpoint_cycles);

    // correctable: bank 0, words 0 to 7, the validity rows of bank 2
    for (int w = 0; w < 8; w++) begin
      flip_stored(macro_of(0, w), w / MRAM_SUBARRAYS, flips(1 + w % 2));
      tick();
    end
    flip_stored(ShadowBase + 2 * MRAM_SUBARRAYS, ValidityRow, flips(2));
    tick();
    flip_stored(ShadowBase + 2 * MRAM_SUBARRAYS + 1, ValidityRow, flips(1));
    tick();

    // uncorrectable: bank 1, three flips in word 5, a CRC-only change in the last word
    flip_stored(macro_of(1, 5), 5 / MRAM_SUBARRAYS, flips(3));
    mark_lost(1, 5);
    tick();
    delta = '0;
    delta[3] = 1'b1;  // a tag bit of the first record in the word, or the only one
    delta[LINE_W-40] = 1'b1;
    tick();
    code_mask = {delta_check, delta};
    flip_stored(macro_of(1, Words - 1), (Words - 1) / MRAM_SUBARRAYS, code_mask);
    mark_lost(1, Words - 1);
    tick();
    expected_errors = 0;
    for (int s = 0; s < set_count; s++) expected_errors += lost[1][s];

    reset_and_wake();
    check(compare_all(1'b0) == 0, "sets of corrected words restored, lost sets invalid");
    check(restore_errors == expected_errors, $sformatf(
          "restore errors %0d, expected %0d", restore_errors, expected_errors));
    check(l2_restored, "l2_restored with lost sets elsewhere");
    reset_and_wake();
    check(compare_all(1'b1) == 0, "no second restore");
  endtask

  // Every write of one shadow row of bank 3 fails, so its word is lost past the retry limit.
  task automatic test_verify_fail();
    longint checkpoint_cycles;
    int word;
    int unsigned cleaned_before[SETS];
    fill_all();
    word = Words / 2 + 1;
    // every set of the word holds a dirty MRAM line
    for (int s = first_set(word); s <= last_set(word); s++) begin
      cleaned_before[s] = g_bank[3].u_bank.mram_cleaned[s];
      g_bank[3].u_bank.line_valid[s][0] = 1'b1;
      g_bank[3].u_bank.dirty[s][0] = 1'b1;
    end
    clear_lost();
    mark_lost(3, word);
    fail_every_write(macro_of(3, word), word / MRAM_SUBARRAYS);
    power_down(checkpoint_cycles);
    $display("checkpoint with a failing word: %0d cycles (target 32000)", checkpoint_cycles);
    check(checkpoint_cycles <= 32_000, "checkpoint with a failing word within 32,000 cycles");
    for (int s = first_set(word); s <= last_set(word); s++) begin
      check(g_bank[3].u_bank.mram_cleaned[s] - cleaned_before[s] == MRAM_WAYS, $sformatf(
            "set %0d: %0d clean steps on MRAM ways",
            s,
            g_bank[3].u_bank.mram_cleaned[s] - cleaned_before[s]
            ));
      check(g_bank[3].u_bank.dirty_mram(s) == 0, $sformatf(
            "set %0d: dirty MRAM lines written back before accept", s));
    end
    check(write_fails[macro_of(3, word)] == 4, $sformatf(
          "failing word written %0d times, expected RETRY_LIMIT + 1", write_fails[macro_of(3, word)]
          ));
    stop_row_failures(macro_of(3, word));
    save_all();
    reset_and_wake();
    check(compare_all(1'b0) == 0, "sets of the failed word invalid, the rest restored");
    check(restore_errors == last_set(word) - first_set(word) + 1, $sformatf(
          "restore errors %0d", restore_errors));
  endtask

  // VALIDITY RECORD WRITE FAILURES
  // Both validity rows of one bank fail every write, so the record fails past the retry limit in
  // one row and again in the other. The power-down must then abort with pwr_deny held until the
  // request falls, and a later reset must not restore. Bank 2 fails its first record (valid
  // clear), which leaves nothing to clear. Bank 1 fails its last record (valid set) after the
  // other banks may have sealed theirs, so every record written is cleared and verified before
  // quiesce is released.
  int unsigned shadow_failures[NUM_BANKS];
  bit accept_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) if (u_dut.shadow_failed[b]) shadow_failures[b]++;
      if (pwr_accept) accept_seen = 1'b1;
    end
  end

  function automatic int validity_macro(input int bank, input int row_half);
    return ShadowBase + bank * MRAM_SUBARRAYS + row_half;
  endfunction

  function automatic longint bank_writes(input int bank);
    longint total = 0;
    for (int s = 0; s < MRAM_SUBARRAYS; s++) total += writes_done[ShadowBase + bank * MRAM_SUBARRAYS + s];
    return total;
  endfunction

  function automatic longint validity_fails(input int bank);
    return write_fails[validity_macro(bank, 0)] + write_fails[validity_macro(bank, 1)];
  endfunction

  function automatic longint validity_writes(input int bank);
    return writes_done[validity_macro(bank, 0)] + writes_done[validity_macro(bank, 1)];
  endfunction

  task automatic fail_validity_rows(input int bank);
    fail_every_write(validity_macro(bank, 0), ValidityRow);
    fail_every_write(validity_macro(bank, 1), ValidityRow);
  endtask

  task automatic stop_validity_failures(input int bank);
    stop_row_failures(validity_macro(bank, 0));
    stop_row_failures(validity_macro(bank, 1));
  endtask

  // The deny must stay up while the request does.
  task automatic hold_deny(input string what);
    int low = 0;
    for (int i = 0; i < 200; i++) begin
      tick();
      if (!pwr_deny || pwr_accept) low++;
    end
    check(low == 0, $sformatf("%s: pwr_deny low or pwr_accept high in %0d of 200 cycles", what, low));
  endtask

  task automatic test_validity_fail();
    answer_e answer;
    longint writes_before;
    longint fails_before;
    longint validity_before;
    longint checkpoint_cycles;
    int attempts;
    attempts = int'(retry_limit) + 1;

    // first record of bank 2
    fill_all();
    foreach (shadow_failures[b]) shadow_failures[b] = 0;
    accept_seen = 1'b0;
    writes_before = bank_writes(2);
    fails_before = validity_fails(2);
    fail_validity_rows(2);
    request(answer);
    check(answer == ANSWER_DENY, $sformatf("first record failing: answered %s", answer.name()));
    $display("first record of bank 2 failing: denied after %0d cycles, %0d failed writes, %0d writes in bank 2",
             answer_cycles, validity_fails(2) - fails_before, bank_writes(2) - writes_before);
    check(shadow_failures[2] != 0 && shadow_failures[0] == 0 && shadow_failures[1] == 0
          && shadow_failures[3] == 0, $sformatf(
          "first record failing: shadow failures by bank %0d %0d %0d %0d",
          shadow_failures[0],
          shadow_failures[1],
          shadow_failures[2],
          shadow_failures[3]
          ));
    check(validity_fails(2) - fails_before == 2 * attempts, $sformatf(
          "first record failing: %0d failed writes, expected RETRY_LIMIT + 1 in each row",
          validity_fails(2) - fails_before));
    check(bank_writes(2) - writes_before == 2 * attempts, $sformatf(
          "first record failing: bank 2 made %0d shadow writes, expected only the %0d record attempts",
          bank_writes(2) - writes_before,
          2 * attempts
          ));
    hold_deny("first record failing");
    release_request();
    check(quiesce_all() == '0 && !accept_seen, "first record failing: quiesce released, never accepted");
    stop_validity_failures(2);
    fill_all();
    reset_and_wake();
    check(compare_all(1'b1) == 0 && !l2_restored, "no restore after the first record failed");

    // last record of bank 1, after its first record verified
    fill_all();
    foreach (shadow_failures[b]) shadow_failures[b] = 0;
    accept_seen = 1'b0;
    pwr_req <= 1'b1;
    while (!pwr_if[1].tag_rd_valid && !pwr_deny && !pwr_accept) tick();
    check(pwr_if[1].tag_rd_valid, "last record failing: bank 1 never started its checkpoint");
    fails_before = validity_fails(1);
    fail_validity_rows(1);
    while (shadow_failures[1] == 0 && !pwr_deny && !pwr_accept) tick();
    stop_validity_failures(1);
    validity_before = validity_writes(1);
    check(validity_fails(1) - fails_before == 2 * attempts, $sformatf(
          "last record failing: %0d failed writes, expected RETRY_LIMIT + 1 in each row",
          validity_fails(1) - fails_before));
    while (!pwr_deny && !pwr_accept) tick();
    check(pwr_deny && !accept_seen, "last record failing: not denied");
    $display("last record of bank 1 failing: %0d failed writes, %0d record writes by bank 1 before the deny",
             validity_fails(1) - fails_before, validity_writes(1) - validity_before);
    check(validity_writes(1) - validity_before == 1 && validity_fails(1) - fails_before == 2 * attempts,
          $sformatf(
          "last record failing: %0d record writes after the failure before the deny, expected one clear",
          validity_writes(1) - validity_before
          ));
    hold_deny("last record failing");
    release_request();
    check(quiesce_all() == '0 && !accept_seen, "last record failing: quiesce released, never accepted");
    fill_all();
    reset_and_wake();
    check(compare_all(1'b1) == 0 && !l2_restored, "no restore after the last record failed");

    // a power-down after the failures completes and restores
    fill_all();
    save_all();
    clear_lost();
    power_down(checkpoint_cycles);
    reset_and_wake();
    check(compare_all(1'b0) == 0 && l2_restored, "roundtrip after the record failures");
  endtask

  // Deny before quiesce, during the checkpoint and after the validity record, each followed by
  // a change of the rows and a reset that must not restore (review case R4).
  task automatic test_deny();
    answer_e answer;
    int cycles;

    // a snoop filter that lists a line
    g_bank[2].u_bank.sf_empty_ctl = 1'b0;
    request(answer);
    check(answer == ANSWER_DENY, "deny with a listed line");
    check(answer_cycles <= 2 && quiesce_all() == '0, $sformatf(
          "denied after %0d cycles, before quiesce", answer_cycles));
    release_request();
    g_bank[2].u_bank.sf_empty_ctl = 1'b1;

    // a line listed by the time the banks are quiesced
    request_late_listing();

    // a core request during the checkpoint
    fill_all();
    pwr_req <= 1'b1;
    cycles = 0;
    while (g_bank[1].u_bank.tag_writes == 0 && pwr_if[1].tag_rd_valid == 1'b0) tick();
    tick(200);
    core_req_valid[2] <= 1'b1;
    tick();
    core_req_valid[2] <= 1'b0;
    while (!pwr_deny && cycles < 5000) begin
      tick();
      cycles++;
    end
    check(pwr_deny, "deny after a core request during the checkpoint");
    release_request();
    check(quiesce_all() == '0, "quiesce released after the deny");
    fill_all();
    reset_and_wake();
    check(compare_all(1'b1) == 0 && !l2_restored, "no restore after a deny in the checkpoint");

    // a request during the drain, seen at a bank
    fill_all();
    pwr_req <= 1'b1;
    while (!pwr_if[0].step_valid) tick();
    tick(50);
    bank_req_valid[3] <= 1'b1;
    tick();
    bank_req_valid[3] <= 1'b0;
    bank_req_credit[3][1] <= 1'b1;
    tick();
    bank_req_credit[3][1] <= 1'b0;
    cycles = 0;
    while (!pwr_deny && cycles < 5000) begin
      tick();
      cycles++;
    end
    check(pwr_deny, "deny after a request reached a bank during the drain");
    release_request();

    // accept, then the request falls without a power-off
    fill_all();
    request(answer);
    check(answer == ANSWER_ACCEPT, "accept before the withdrawal");
    release_request();
    check(quiesce_all() == '0, "quiesce released after the withdrawal");
    fill_all();
    reset_and_wake();
    check(compare_all(1'b1) == 0 && !l2_restored, "no restore after an accepted request fell");
  endtask

  // The snoop filter of bank 1 lists a line after the request was taken, before quiesce ends.
  task automatic request_late_listing();
    int cycles;
    pwr_req <= 1'b1;
    tick(3);
    check(quiesce_all() == '1, "quiesce requested");
    g_bank[1].u_bank.sf_empty_ctl = 1'b0;
    cycles = 0;
    while (!pwr_deny && !pwr_accept && cycles < 100_000) begin
      tick();
      cycles++;
    end
    check(pwr_deny, "deny when a line is listed at quiesce");
    check(g_bank[0].u_bank.steps_seen[MAINT_CLEAN_INV_SET_WAY] == 0, "no drain after the deny");
    release_request();
    g_bank[1].u_bank.sf_empty_ctl = 1'b1;
  endtask

  // Reset in the middle of a checkpoint and of a restore, each followed by a request in the
  // first cycle after wake.
  task automatic test_reset();
    answer_e answer;
    longint  checkpoint_cycles;

    fill_all();
    pwr_req <= 1'b1;
    while (g_bank[0].u_bank.tag_writes == 0 && !pwr_if[0].tag_rd_valid) tick();
    tick(SETS * 3);
    rst_n   <= 1'b0;
    pwr_req <= 1'b0;
    tick(5);
    rst_n <= 1'b1;
    tick();
    while (restore_busy_all() != '0) tick();
    check(!l2_restored && tag_writes_all() == 0, "no restore after a reset in the checkpoint");

    // request in the first cycle after wake
    fill_all();
    save_all();
    clear_lost();
    power_down(checkpoint_cycles);
    rst_n <= 1'b0;
    tick(5);
    rst_n   <= 1'b1;
    pwr_req <= 1'b0;
    while (g_bank[0].u_bank.tag_writes < SETS / 2) tick();
    rst_n <= 1'b0;
    tick(5);
    rst_n <= 1'b1;
    tick();
    while (restore_busy_all() != '0) tick();
    check(compare_all(1'b0) == 0, "second restore after a reset in the first");
    check(l2_restored, "l2_restored after the second restore");

    // restore_busy fell in this cycle, the first in which the bank is ready
    fill_all();
    save_all();
    request(answer);
    check(answer == ANSWER_ACCEPT, "request right after wake accepted");
    reset_and_wake();
    check(compare_all(1'b0) == 0, "restore of the checkpoint taken right after wake");
  endtask

  // Way pair 0 of bank 1 turns off while pair_busy stays high for 300 cycles (review case L1).
  task automatic test_pairs();
    int unsigned dirty_before;
    int unsigned write_backs_before;
    fill_all();
    dirty_before = g_bank[1].u_bank.pair_left(0, 1'b1);
    write_backs_before = g_bank[1].u_bank.write_backs;
    g_bank[1].u_bank.pair_busy_ctl = 2'b01;
    cfg.pair_gate[2] <= 1'b1;
    tick(3);
    check(pwr_if[1].pair_off_req == 2'b01, "pair leaves allocation at once");
    for (int i = 0; i < 300; i++) begin
      tick();
      if (pwr_if[1].step_valid) begin
        check(1'b0, "step while the pair is still busy");
        break;
      end
    end
    check(sram_pair_pwr_en[2] && pwr_busy, "pair powered while busy");
    g_bank[1].u_bank.pair_busy_ctl = 2'b00;
    while (!pair_status[2]) begin
      tick();
      if (!sram_pair_pwr_en[2] && !pair_status[2]) check(1'b0, "enable fell before the status");
    end
    check(!sram_pair_pwr_en[2], "pair off");
    check(!g_bank[1].u_bank.pending(), "write-backs ended before the pair went off");
    check(g_bank[1].u_bank.pair_left(0, 1'b0) == 0, "pair drained");
    check(g_bank[1].u_bank.write_backs - write_backs_before == dirty_before, $sformatf(
          "%0d write-backs for %0d dirty lines",
          g_bank[1].u_bank.write_backs - write_backs_before,
          dirty_before
          ));
    check(g_bank[1].u_bank.pair_left(1, 1'b0) != 0 && sram_pair_pwr_en == 8'hFB,
          "other pairs untouched");

    // a power-down request is denied while pair 1 of bank 0 moves
    cfg.pair_gate[1] <= 1'b1;
    g_bank[0].u_bank.pair_busy_ctl = 2'b10;
    tick(3);
    begin
      answer_e answer;
      request(answer);
      check(answer == ANSWER_DENY, "deny while a pair moves");
      pwr_req <= 1'b0;
      tick(2);
    end
    g_bank[0].u_bank.pair_busy_ctl = 2'b00;
    while (!pair_status[1]) tick();

    // turn both back on
    g_bank[1].u_bank.fill_random();
    cfg.pair_gate <= '0;
    tick(2);
    check(sram_pair_pwr_en[2] || sram_pair_pwr_en[1], "enable rises first");
    while (pair_status != '0) begin
      tick();
      if (pair_status[2]) check(sram_pair_pwr_en[2], "enable high during the on sequence");
    end
    check(pwr_if[1].pair_off_req == '0 && sram_pair_pwr_en == '1, "pairs back in allocation");
    check(g_bank[1].u_bank.pair_left(0, 1'b0) == 0, "pair tags invalidated on power-up");
    check(g_bank[1].u_bank.steps_seen[MAINT_INVALIDATE_SET_WAY] >= 2 * SETS,
          "invalidate steps over the pair");
  endtask

  // PAIR CHANGES THAT MEET
  // A second PAIR_GATE write lands 2 to 40 cycles after the first, while pair 0 of the bank
  // is on its way. Whenever nothing is in progress, every enable and off request must follow
  // its PAIR_STATUS bit, and the end state must follow the last write.
  bit rest_watch = 1'b0;
  int unsigned rest_cycles = 0;

  function automatic logic [NUM_BANKS*SRAM_PAIRS-1:0] off_req_all();
    return {
      pwr_if[3].pair_off_req, pwr_if[2].pair_off_req, pwr_if[1].pair_off_req, pwr_if[0].pair_off_req
    };
  endfunction

  always @(posedge clk) begin
    if (rst_n && rest_watch && !pwr_busy) begin
      rest_cycles++;
      if (sram_pair_pwr_en != ~pair_status || off_req_all() != pair_status) begin
        check(1'b0, $sformatf(
              "at rest: enables %b, off requests %b, PAIR_STATUS %b",
              sram_pair_pwr_en,
              off_req_all(),
              pair_status
              ));
      end
    end
  end

  task automatic settle_pairs(input string what);
    int unsigned quiet;
    longint start;
    quiet = 0;
    start = now;
    while (quiet < 8) begin
      tick();
      quiet = pwr_busy ? 0 : quiet + 1;
      if (now - start > 100_000) begin
        check(1'b0, $sformatf("%s: pair transitions still running after 100,000 cycles", what));
        break;
      end
    end
  endtask

  task automatic pair_writes(input int bank, input logic [SRAM_PAIRS-1:0] start_gate,
                             input logic [SRAM_PAIRS-1:0] first, input logic [SRAM_PAIRS-1:0] last,
                             input int offset);
    string what;
    what = $sformatf("bank %0d, PAIR_GATE %b then %b after %0d cycles", bank, first, last, offset);
    cfg.pair_gate[bank*SRAM_PAIRS+:SRAM_PAIRS] <= start_gate;
    settle_pairs(what);
    check(pair_status[bank*SRAM_PAIRS+:SRAM_PAIRS] == start_gate, $sformatf(
          "%s: PAIR_STATUS %b before the writes", what, pair_status[bank*SRAM_PAIRS+:SRAM_PAIRS]));
    cfg.pair_gate[bank*SRAM_PAIRS+:SRAM_PAIRS] <= first;
    tick(offset);
    check(pwr_busy, $sformatf("%s: no transition in progress at the second write", what));
    cfg.pair_gate[bank*SRAM_PAIRS+:SRAM_PAIRS] <= last;
    settle_pairs(what);
    check(
        pair_status == cfg.pair_gate && sram_pair_pwr_en == ~cfg.pair_gate &&
            off_req_all() == cfg.pair_gate,
        $sformatf(
        "%s: PAIR_STATUS %b, enables %b, off requests %b",
        what,
        pair_status,
        sram_pair_pwr_en,
        off_req_all()
        ));
  endtask

  task automatic test_pairs_meet();
    int unsigned step;
    int unsigned cases;
    if (!$value$plusargs("MEET_STEP=%d", step)) step = 1;
    cases = 0;
    rest_watch = 1'b1;
    for (int offset = 2; offset <= 40; offset += int'(step)) begin
      int bank;
      bank = offset % NUM_BANKS;
      // both off, on again, then pair 1 off during pair 0's power-up
      pair_writes(bank, 2'b11, 2'b00, 2'b10, offset);
      // pair 0 on with pair 1 off, then pair 1's change withdrawn
      pair_writes(bank, 2'b01, 2'b10, 2'b00, offset);
      cases += 2;
    end
    cfg.pair_gate <= '0;
    settle_pairs("pairs back on");
    rest_watch = 1'b0;
    $display("pairs_meet: %0d cases, %0d cycles at rest checked", cases, rest_cycles);
  endtask

  // Clock gating against idle time and wake sources.
  task automatic test_gate();
    int unsigned edges_before;
    int unsigned sent[NUM_BANKS];
    cfg.clock_gate_en <= 1'b1;
    cfg.gate_idle <= 16'd10;
    tick(30);
    edges_before = g_bank[0].u_bank.edges;
    tick(100);
    check(g_bank[0].u_bank.edges == edges_before, "idle bank clock stopped");
    check(bank_clock_en == '0, "every idle bank gated");

    // test mode opens the gates
    test_mode <= 1'b1;
    tick(20);
    check(g_bank[0].u_bank.edges - edges_before >= 18, "test_mode runs the clock");
    test_mode <= 1'b0;
    tick(20);

    // random wake events must each reach their bank
    cfg.gate_idle <= 16'd0;  // acts as 2
    sent[0] = g_bank[0].u_bank.events_seen;
    sent[1] = g_bank[1].u_bank.events_seen;
    sent[2] = g_bank[2].u_bank.events_seen;
    sent[3] = g_bank[3].u_bank.events_seen;
    for (int i = 0; i < 2000; i++) begin
      logic [NUM_BANKS-1:0] pulse;
      pulse = NUM_BANKS'($urandom_range(15)) & NUM_BANKS'($urandom_range(15));
      event_pulse <= pulse;
      bank_wake   <= pulse;
      for (int b = 0; b < NUM_BANKS; b++) sent[b] += pulse[b];
      tick();
    end
    event_pulse <= '0;
    bank_wake   <= '0;
    tick(5);
    check(
        g_bank[0].u_bank.events_seen == sent[0] && g_bank[1].u_bank.events_seen == sent[1] &&
          g_bank[2].u_bank.events_seen == sent[2] && g_bank[3].u_bank.events_seen == sent[3],
        "every event reached its gated bank");

    // a busy bank keeps its clock, and gating cannot lose a pair drain
    g_bank[3].u_bank.busy_ctl = 50;
    bank_wake[3] <= 1'b1;
    tick();
    bank_wake[3] <= 1'b0;
    tick();
    edges_before = g_bank[3].u_bank.edges;
    tick(20);
    check(g_bank[3].u_bank.edges - edges_before == 20, "busy bank clocked");
    test_pairs();
    cfg.clock_gate_en <= 1'b0;
  endtask

  // CONFIGURATION AND RUN
  string name;

  initial begin
    cfg.clock_gate_en = 1'b0;
    cfg.gate_idle = 16'd64;
    cfg.pair_gate = '0;
    retry_limit = 3'd3;
    clear_all();
    if (!$value$plusargs("TEST=%s", name)) $fatal(1, "no +TEST=<name> given");
    reset_and_wake();
    // a first wake from random shadow contents must not restore
    check(!l2_restored && tag_writes_all() == 0, "no restore from random shadow contents");
    case (name)
      "roundtrip": test_roundtrip();
      "flips": test_flips();
      "verify_fail": test_verify_fail();
      "validity_fail": test_validity_fail();
      "deny": test_deny();
      "reset": test_reset();
      "pairs": test_pairs();
      "gate": test_gate();
      "pairs_meet": test_pairs_meet();
      default: $fatal(1, "unknown test %s", name);
    endcase
    report($sformatf("tb_pwr %s at %0d sets", name, SETS));
    $finish;
  end

endmodule
