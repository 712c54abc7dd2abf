// Unit testbench of the MRAM controller, driving the bank side of its interface.
// Testbench processes update shared counters in place and pass ints that drivers truncate.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module tb_mramc #(
    parameter int SETS = 1024
);
  import bt_pkg::*;
  import bt_mram_inject_pkg::*;

  localparam int BANK = 1;
  localparam int TAG_W = 6;
  localparam int SET_W = $clog2(SETS);
  localparam int TAGS = 1 << TAG_W;
  localparam int UNLOADED_LATENCY = 15;  // issue 1, macro 13, zero-syndrome check 1
  localparam int WRITE_WAIT_LIMIT = 16;
  localparam int COMMAND_WAIT = WRITE_WAIT_LIMIT + 2 * MRAM_RQ_ENTRIES + 2;
  localparam int PORT_WAIT = MRAM_SUBARRAYS;  // a start behind the other readers of its line
  localparam int WRITE_BOUND = 2 * COMMAND_WAIT + 58 + PORT_WAIT;  // head of its queue, no failure
  localparam int FORWARD_LATENCY = 2;  // accept stage 1, queue line 1
  localparam int FILL_ISSUE = 3;  // accept stage, start, write command with the queue line
  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam int IDLE_TIMEOUT = 20_000;

  typedef logic [LINE_W-1:0] line_t;

  logic clk;
  logic rst_n;

  bt_mram_if #(
      .SET_W(SET_W),
      .TAG_W(TAG_W)
  ) mram_if ();

  logic [MRAM_SUBARRAYS-1:0] evt_write;
  logic [MRAM_SUBARRAYS-1:0] evt_skip;
  logic [MRAM_SUBARRAYS-1:0] evt_verify_fail;
  logic [MRAM_SUBARRAYS-1:0] evt_retire;
  logic                      evt_forward;
  logic                      evt_corrected;
  logic                      evt_uncorrectable;

  bt_mramc #(
      .SETS (SETS),
      .TAG_W(TAG_W)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .bank_id            (BANK_W'(BANK)),
      .mram_if            (mram_if.ctrl),
      .evt_write_o        (evt_write),
      .evt_skip_o         (evt_skip),
      .evt_verify_fail_o  (evt_verify_fail),
      .evt_retire_o       (evt_retire),
      .evt_forward_o      (evt_forward),
      .evt_corrected_o    (evt_corrected),
      .evt_uncorrectable_o(evt_uncorrectable)
  );

  tb_mramc_ref #(
      .SET_W(SET_W),
      .TAG_W(TAG_W)
  ) u_ref (
      .clk  (clk),
      .rst_n(rst_n),
      .mon  (mram_if)
  );

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    if (u_ref.cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", WATCHDOG_CYCLES);
  end

  // EVENT COUNTS
  longint count_write;
  longint count_skip;
  longint count_verify_fail;
  longint count_retire;
  longint count_forward;
  longint count_corrected;
  longint count_uncorrectable;

  initial begin
    count_write = 0;
    count_skip = 0;
    count_verify_fail = 0;
    count_retire = 0;
    count_forward = 0;
    count_corrected = 0;
    count_uncorrectable = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      count_write += $countones(evt_write);
      count_skip += $countones(evt_skip);
      count_verify_fail += $countones(evt_verify_fail);
      count_retire += $countones(evt_retire);
      count_forward += longint'(evt_forward);
      count_corrected += longint'(evt_corrected);
      count_uncorrectable += longint'(evt_uncorrectable);
    end
  end

  // ORDER CASES REACHED
  // Read from the accept stage, only to show that a directed test met its case. Data is checked
  // by the reference.
  longint seen_forward_merge;  // forwarded read and merge of one entry in one cycle
  longint seen_forward_stage;  // forwarded read of the entry the stage register writes
  longint seen_start_merge;  // engine start and merge of one entry in one cycle
  longint seen_retire_read_merge;  // retirement read and merge of its entry in one cycle
  longint seen_retire_first_merge;  // merge in the first cycle of the retirement request
  longint seen_retire_fire_merge;  // handshake with a merge of its entry in the accept stage

  initial begin
    seen_forward_merge = 0;
    seen_forward_stage = 0;
    seen_start_merge = 0;
    seen_retire_read_merge = 0;
    seen_retire_first_merge = 0;
    seen_retire_fire_merge = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.line_forward && u_dut.wr_in_valid_q && u_dut.wr_hit[u_dut.rd_hit_entry]) begin
        seen_forward_merge++;
      end
      if (u_dut.forward_bypass) seen_forward_stage++;
      for (int s = 0; s < MRAM_SUBARRAYS; s++) begin
        if (u_dut.sub_start[s] && u_dut.wr_in_valid_q && u_dut.wr_hit[u_dut.sub_head_entry[s]]) begin
          seen_start_merge++;
        end
      end
      if (u_dut.retire_load && u_dut.wr_in_valid_q && u_dut.wr_hit[u_dut.retire_pick]) begin
        seen_retire_read_merge++;
      end
      if (u_dut.retire_load_q && u_dut.wr_in_valid_q && u_dut.wr_hit[u_dut.retire_entry_q]) begin
        seen_retire_first_merge++;
      end
      if (u_dut.retire_fire && u_dut.wr_in_valid_q && u_dut.wr_hit[u_dut.retire_entry_q]) begin
        seen_retire_fire_merge++;
      end
    end
  end

  // HELPERS
  int tests_passed;
  int next_tag;

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic ticks(input int count);
    repeat (count) tick();
  endtask

  // Tests name sets freely, and every helper folds them into the configured size.
  function automatic int key_of(input int set, input int way);
    return ((set % SETS) << MRAM_WAY_W) | way;
  endfunction

  function automatic int set_of_key(input int key);
    return key >> MRAM_WAY_W;
  endfunction

  function automatic int way_of_key(input int key);
    return key & ((1 << MRAM_WAY_W) - 1);
  endfunction

  function automatic int macro_of(input int set);
    return BANK * 8 + (set % MRAM_SUBARRAYS);
  endfunction

  function automatic int row_of(input int set, input int way);
    return ((set % SETS) / MRAM_SUBARRAYS) * MRAM_WAYS + way;
  endfunction

  function automatic line_t random_line();
    line_t value;
    for (int i = 0; i < LINE_W / 32; i++) value[i*32+:32] = $urandom();
    return value;
  endfunction

  // Changes exactly the words set in the mask, each to a new value.
  function automatic line_t change_words(input line_t value, input logic [7:0] mask);
    line_t result;
    result = value;
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      if (mask[w]) begin
        result[w*WORD_W+:WORD_W] = ~value[w*WORD_W+:WORD_W] ^ {$urandom(), $urandom()} & 64'hffff_0000_ffff_0000;
      end
    end
    return result;
  endfunction

  function automatic int free_tag();
    for (int i = 0; i < TAGS; i++) begin
      int t;
      t = (next_tag + i) % TAGS;
      if (!u_ref.tag_busy[t]) begin
        next_tag = t + 1;
        return t;
      end
    end
    $fatal(1, "no free tag");
    return 0;
  endfunction

  // DRIVERS
  // Every driver acts one time unit after the clock edge, so the controller samples the
  // values at the next edge.
  task automatic drive_read(input int set, input int way, output int tag);
    if (mram_if.rd_space == '0) $fatal(1, "drive_read with rd_space zero");
    tag = free_tag();
    u_ref.tag_busy[tag] = 1'b1;
    mram_if.rd_valid = 1'b1;
    mram_if.rd_set = SET_W'(set % SETS);
    mram_if.rd_way = MRAM_WAY_W'(way);
    mram_if.rd_tag = TAG_W'(tag);
  endtask

  task automatic drive_write(input int set, input int way, input line_t data, input bit full);
    if (mram_if.wr_space == '0) $fatal(1, "drive_write with wr_space zero");
    mram_if.wr_valid = 1'b1;
    mram_if.wr_set   = SET_W'(set);
    mram_if.wr_way   = MRAM_WAY_W'(way);
    mram_if.wr_data  = data;
    mram_if.wr_full  = full;
  endtask

  task automatic release_ports();
    mram_if.rd_valid = 1'b0;
    mram_if.wr_valid = 1'b0;
  endtask

  task automatic push_read(input int set, input int way, output int tag);
    int waited;
    waited = 0;
    while (mram_if.rd_space == '0) begin
      tick();
      waited++;
      if (waited > IDLE_TIMEOUT) $fatal(1, "rd_space stuck at zero");
    end
    drive_read(set, way, tag);
    tick();
    mram_if.rd_valid = 1'b0;
  endtask

  task automatic push_write(input int set, input int way, input line_t data, input bit full);
    int waited;
    waited = 0;
    while (mram_if.wr_space == '0) begin
      tick();
      waited++;
      if (waited > IDLE_TIMEOUT) $fatal(1, "wr_space stuck at zero");
    end
    drive_write(set, way, data, full);
    tick();
    mram_if.wr_valid = 1'b0;
  endtask

  task automatic wait_reads();
    int waited;
    waited = 0;
    while (u_ref.outstanding() != 0) begin
      tick();
      waited++;
      if (waited > IDLE_TIMEOUT) $fatal(1, "reads unanswered: %0d", u_ref.outstanding());
    end
  endtask

  // A push shows in occupancy two cycles later.
  task automatic wait_idle();
    int waited;
    waited = 0;
    ticks(2);
    while (u_ref.outstanding() != 0 || mram_if.occupancy != '0 || mram_if.retire_valid ||
           mram_if.wr_valid || mram_if.rd_valid) begin
      tick();
      waited++;
      if (waited > IDLE_TIMEOUT) begin
        $fatal(1, "not idle: reads %0d occupancy %0d", u_ref.outstanding(), mram_if.occupancy);
      end
    end
    ticks(2);
  endtask

  task automatic read_all_known();
    int tag;
    foreach (u_ref.line[key]) push_read(set_of_key(key), way_of_key(key), tag);
    wait_reads();
  endtask

  task automatic pass(input string name);
    tests_passed++;
    $display("[%0d] %s passed", u_ref.cycle, name);
  endtask

  // RETIREMENT RESPONDER
  bit retire_auto;
  int retire_delay_max;

  initial begin
    mram_if.retire_ready = 1'b0;
    forever begin
      tick();
      if (retire_auto) mram_if.retire_ready = 1'b0;
      if (retire_auto && mram_if.retire_valid) begin
        ticks($urandom % (retire_delay_max + 1));
        mram_if.retire_ready = 1'b1;
      end
    end
  end

  // TESTS
  task automatic test_latency();
    int tag;
    line_t data;
    data = random_line();
    push_write(4, 4, data, 1'b1);
    wait_idle();
    push_read(4, 4, tag);
    wait_reads();
    $display("unloaded read latency: %0d cycles", u_ref.last_latency[tag]);
    if (u_ref.last_latency[tag] != UNLOADED_LATENCY) begin
      $fatal(1, "unloaded read latency %0d, expected %0d", u_ref.last_latency[tag],
             UNLOADED_LATENCY);
    end
    push_write(4, 4, random_line(), 1'b1);
    push_read(4, 4, tag);
    wait_reads();
    $display("forwarded read latency: %0d cycles", u_ref.last_latency[tag]);
    if (u_ref.last_latency[tag] > UNLOADED_LATENCY) $fatal(1, "forwarded read slower than array");
    wait_idle();
    pass("latency");
  endtask

  // Sixteen lines to sub-array 0 back to back, then a seventeenth that must wait for space.
  task automatic test_back_to_back();
    longint writes_before;
    int tag;
    writes_before = writes_done[macro_of(0)];
    mram_if.threshold = 5'd16;
    for (int i = 0; i < 16; i++) push_write(4 * i, i % MRAM_WAYS, random_line(), 1'b1);
    if (mram_if.wr_space != '0) $fatal(1, "wr_space %0d with a full queue", mram_if.wr_space);
    tick();
    if (mram_if.occupancy != 5'd16) $fatal(1, "occupancy %0d, expected 16", mram_if.occupancy);
    if (!mram_if.over_threshold) $fatal(1, "over_threshold low at 16 entries");
    push_write(64, 4, random_line(), 1'b1);
    for (int i = 0; i < 17; i++) push_read(4 * i, i % MRAM_WAYS, tag);
    wait_idle();
    if (writes_done[macro_of(0)] - writes_before != 17) $fatal(1, "expected 17 array writes");
    for (int i = 0; i < 17; i++) push_read(4 * i, i % MRAM_WAYS, tag);
    wait_reads();
    mram_if.threshold = 5'd12;
    pass("back-to-back writes");
  endtask

  // A read and a write of one row at every offset, in both orders, with the row idle,
  // already queued but not started, and under a write in progress.
  task automatic test_read_write_race();
    int tag;
    int set;
    int way;
    set = 9;
    way = 7;
    for (int variant = 0; variant < 6; variant++) begin
      for (int offset = 0; offset <= 20; offset++) begin
        bit read_first;
        bit full;
        read_first = variant[0];
        full = variant[1];
        push_write(set, way, random_line(), 1'b1);
        wait_idle();
        if (variant >= 4) begin
          force_busy(macro_of(set), 30);
          push_write(set, way, change_words(u_ref.line[key_of(set, way)], 8'h0f), 1'b0);
        end
        if (read_first) begin
          drive_read(set, way, tag);
        end else begin
          drive_write(set, way, change_words(u_ref.line[key_of(set, way)], 8'h81), full);
        end
        for (int c = 0; c < offset; c++) begin
          tick();
          release_ports();
        end
        if (read_first) begin
          drive_write(set, way, change_words(u_ref.line[key_of(set, way)], 8'h3c), full);
        end else begin
          drive_read(set, way, tag);
        end
        tick();
        release_ports();
        push_read(set, way, tag);
        wait_idle();
        push_read(set, way, tag);
        wait_reads();
      end
    end
    pass("read and write race, offsets 0 to 20");
  endtask

  // A rewrite of a queued row at offsets that fall before the start, during the compare
  // read, during the array write and after it, with reads in between.
  task automatic test_merge_race();
    int tag;
    int set;
    int way;
    set = 22;
    way = 3;
    for (int full_case = 0; full_case < 2; full_case++) begin
      for (int offset = 1; offset <= 70; offset++) begin
        push_write(set, way, random_line(), 1'b1);
        wait_idle();
        push_write(set, way, change_words(u_ref.line[key_of(set, way)], 8'h11), full_case == 1);
        ticks(offset - 1);
        push_write(set, way, change_words(u_ref.line[key_of(set, way)], 8'h90), 1'b0);
        push_read(set, way, tag);
        if (mram_if.occupancy > 5'd1) $fatal(1, "two entries for one row");
        push_write(set, way, change_words(u_ref.line[key_of(set, way)], 8'h02), 1'b0);
        wait_idle();
        push_read(set, way, tag);
        wait_reads();
      end
    end
    pass("merge race, offsets 1 to 70");
  endtask

  // A read waiting behind a busy sub-array must return the old line when a new line is
  // written into its row meanwhile.
  task automatic test_busy_read_then_fill();
    int tag;
    int first_tag;
    line_t old_line;
    old_line = random_line();
    push_write(13, 5, old_line, 1'b1);
    wait_idle();

    force_busy(macro_of(13), 60);
    ticks(2);
    push_read(13, 5, first_tag);
    ticks(3);
    push_write(13, 5, random_line(), 1'b1);
    push_read(13, 5, tag);
    wait_reads();
    if (u_ref.last_latency[first_tag] < 40) begin
      $fatal(1, "read did not wait for the busy sub-array: %0d cycles",
             u_ref.last_latency[first_tag]);
    end

    // the same with a long write of another row in progress
    push_write(13, 6, random_line(), 1'b1);
    wait_idle();
    push_write(17, 1, random_line(), 1'b1);
    ticks(6);
    push_read(13, 6, first_tag);
    push_write(13, 6, random_line(), 1'b1);
    push_read(13, 6, tag);
    wait_idle();
    read_all_known();
    pass("read behind busy sub-array, new line written");
  endtask

  // Occupancy counts rows, so merges add nothing, and over_threshold follows the register.
  task automatic test_threshold();
    int rows;
    for (int s = 0; s < MRAM_SUBARRAYS; s++) force_busy(BANK * 8 + s, 400);
    ticks(2);
    rows = 0;
    for (int i = 0; i < 10; i++) begin
      push_write(100 + i, 2, random_line(), 1'b1);
      rows++;
      if (i % 3 == 0) push_write(100 + i, 2, random_line(), 1'b1);
    end
    ticks(2);
    if (mram_if.occupancy != 5'(rows))
      $fatal(1, "occupancy %0d, expected %0d", mram_if.occupancy, rows);
    if (mram_if.wr_space != 5'(MRAM_WQ_ENTRIES - rows)) $fatal(1, "wr_space %0d", mram_if.wr_space);
    mram_if.threshold = 5'd11;
    ticks(2);
    if (mram_if.over_threshold) $fatal(1, "over_threshold high below the threshold");
    mram_if.threshold = 5'd10;
    ticks(2);
    if (!mram_if.over_threshold) $fatal(1, "over_threshold low at the threshold");
    mram_if.threshold = 5'd12;
    for (int s = 0; s < MRAM_SUBARRAYS; s++) force_busy(BANK * 8 + s, 0);
    wait_idle();
    if (mram_if.over_threshold) $fatal(1, "over_threshold high with an empty queue");
    read_all_known();
    pass("occupancy and threshold");
  endtask

  // Unchanged words are not written, and a write with no changed word is dropped.
  task automatic test_compare_skip();
    int macro;
    int tag;
    longint words_before;
    longint writes_before;
    longint skips_before;
    int set;
    set   = 30;
    macro = macro_of(set);
    push_write(set, 8, random_line(), 1'b1);
    wait_idle();
    for (int k = 0; k < 6; k++) begin
      logic [7:0] mask;
      int changed;
      mask = (k == 0) ? 8'h00 : (k == 1) ? 8'hff : 8'($urandom);
      changed = $countones(mask);
      words_before = words_written[macro];
      writes_before = writes_done[macro];
      skips_before = count_skip;
      push_write(set, 8, change_words(u_ref.line[key_of(set, 8)], mask), 1'b0);
      wait_idle();
      if (words_written[macro] - words_before != longint'(changed)) begin
        $fatal(1, "compare-before-write wrote %0d words for %0d changed",
               words_written[macro] - words_before, changed);
      end
      if (changed == 0 && (writes_done[macro] != writes_before || count_skip != skips_before + 1)) begin
        $fatal(1, "unchanged line was not dropped");
      end
      push_read(set, 8, tag);
      wait_reads();
    end
    // a fill writes every word even when nothing changed
    words_before = words_written[macro];
    push_write(set, 8, u_ref.line[key_of(set, 8)], 1'b1);
    wait_idle();
    if (words_written[macro] - words_before != 8) $fatal(1, "fill did not write every word");
    pass("compare before write");
  endtask

  // Failures within the retry limit are hidden, and a partial write retried after a
  // failure rewrites every word.
  task automatic test_verify_retry();
    int macro;
    int tag;
    longint writes_before;
    longint words_before;
    longint fails_before;
    int set;
    set = 41;
    macro = macro_of(set);
    mram_if.retry_limit = 3'd3;

    writes_before = writes_done[macro];
    fails_before = count_verify_fail;
    fail_next_writes(macro, 3);
    push_write(set, 0, random_line(), 1'b1);
    ticks(30);
    push_read(set, 0, tag);
    wait_idle();
    if (writes_done[macro] - writes_before != 4) $fatal(1, "expected 4 attempts");
    if (count_verify_fail - fails_before != 3) $fatal(1, "expected 3 verify-fail events");
    push_read(set, 0, tag);
    wait_reads();

    words_before = words_written[macro];
    fail_next_writes(macro, 1);
    push_write(set, 0, change_words(u_ref.line[key_of(set, 0)], 8'h04), 1'b0);
    wait_idle();
    if (words_written[macro] - words_before != 9)
      $fatal(1, "retry after a failure did not write every word");
    push_read(set, 0, tag);
    wait_reads();
    pass("verify failure and retry");
  endtask

  // A row whose writes always fail is retired with its current data, keeps serving reads
  // until the handshake, and takes a rewrite while it waits.
  task automatic test_retire(input int limit);
    int macro;
    int tag;
    int set;
    int way;
    longint writes_before;
    longint retire_before;
    set = 50 + limit;
    way = 11;
    macro = macro_of(set);
    retire_auto = 1'b0;
    mram_if.retry_limit = 3'(limit);
    push_write(set, way, random_line(), 1'b1);
    wait_idle();

    writes_before = writes_done[macro];
    retire_before = u_ref.retirements;
    fail_every_write(macro, row_of(set, way));
    push_write(set, way, change_words(u_ref.line[key_of(set, way)], 8'h10), 1'b0);
    push_write(set + 4, way, random_line(), 1'b1);
    while (!mram_if.retire_valid) tick();
    if (writes_done[macro] - writes_before != 64'(limit + 1)) begin
      $fatal(1, "retired after %0d attempts, limit %0d", writes_done[macro] - writes_before, limit);
    end
    if (int'(mram_if.retire_set) != set % SETS || int'(mram_if.retire_way) != way)
      $fatal(1, "wrong row retired");
    for (int i = 0; i < 3; i++) begin
      push_read(set, way, tag);
      ticks(5);
    end
    push_write(set, way, change_words(u_ref.line[key_of(set, way)], 8'h21), 1'b0);
    push_read(set, way, tag);
    ticks(40);
    if (!mram_if.retire_valid) $fatal(1, "retire_valid dropped before retire_ready");
    if (writes_done[macro] - writes_before != 64'(limit + 2)) begin
      $fatal(1, "a retiring entry wrote the array again");
    end
    // the handshake comes one cycle after a last rewrite, which is still in the accept stage
    push_write(set, way, change_words(u_ref.line[key_of(set, way)], 8'h40), 1'b0);
    mram_if.retire_ready = 1'b1;
    tick();
    mram_if.retire_ready = 1'b0;
    if (u_ref.retirements != retire_before + 1) $fatal(1, "retirement not seen");
    stop_row_failures(macro);
    wait_idle();
    push_write(set, way, random_line(), 1'b1);
    wait_idle();
    push_read(set, way, tag);
    wait_reads();
    retire_auto = 1'b1;
    mram_if.retry_limit = 3'd3;
    pass($sformatf("retirement at retry limit %0d", limit));
  endtask

  // ORDER OF A FORWARDED READ AND A MERGE
  // The read returns the entry as it was when the read was accepted: a merge accepted in the
  // same cycle stays hidden, and a write accepted one cycle earlier, still in the stage register
  // as the read takes the entry, is seen. The sub-array is held busy so that the entry stays.
  task automatic test_forward_merge_order();
    int tag;
    int set;
    int way;
    int key;
    longint merge_before;
    longint stage_before;
    set = 90;
    way = 6;
    key = key_of(set, way);
    merge_before = seen_forward_merge;
    stage_before = seen_forward_stage;
    push_write(set, way, random_line(), 1'b1);
    wait_idle();
    for (int round = 0; round < 4; round++) begin
      force_busy(macro_of(set), 300);
      ticks(2);
      push_write(set, way, change_words(u_ref.line[key], 8'h0f), round[0]);
      ticks(3 + round);

      drive_read(set, way, tag);
      drive_write(set, way, change_words(u_ref.line[key], 8'hf0), 1'b0);
      tick();
      release_ports();
      ticks(round);

      drive_write(set, way, change_words(u_ref.line[key], 8'h3c), 1'b0);
      tick();
      release_ports();
      drive_read(set, way, tag);
      drive_write(set, way, change_words(u_ref.line[key], 8'hc3), round[1]);
      tick();
      release_ports();

      wait_reads();
      force_busy(macro_of(set), 0);
      wait_idle();
      push_read(set, way, tag);
      wait_reads();
    end
    if (seen_forward_merge - merge_before < 8 || seen_forward_stage - stage_before < 4) begin
      $fatal(1, "forward order test met %0d merges and %0d staged writes",
             seen_forward_merge - merge_before, seen_forward_stage - stage_before);
    end
    pass("forwarded read against a merge of its entry");
  endtask

  // ORDER OF AN ENGINE START AND A MERGE
  // A merge accepted in the cycle its entry starts comes after the start. The engine writes the
  // line it read, the merge marks the entry for a restart, and the next attempt writes the
  // merged line.
  task automatic test_start_merge_order();
    int tag;
    int set;
    int way;
    int key;
    int macro;
    longint starts_before;
    longint writes_before;
    set = 94;
    way = 5;
    key = key_of(set, way);
    macro = macro_of(set);
    starts_before = seen_start_merge;
    push_write(set, way, random_line(), 1'b1);
    wait_idle();
    for (int round = 0; round < 4; round++) begin
      writes_before = writes_done[macro];
      drive_write(set, way, change_words(u_ref.line[key], 8'h55), round[0]);
      tick();
      release_ports();
      drive_write(set, way, change_words(u_ref.line[key], 8'haa), round[1]);
      tick();
      release_ports();
      wait_idle();
      if (writes_done[macro] == writes_before) $fatal(1, "the merged line was not written");
      push_read(set, way, tag);
      wait_reads();
    end
    if (seen_start_merge - starts_before != 4) begin
      $fatal(1, "start order test met %0d starts with a merge, expected 4",
             seen_start_merge - starts_before);
    end
    pass("engine start against a merge of its entry");
  endtask

  // ORDER OF A RETIREMENT AND A MERGE
  // A merge accepted before the handshake is part of the retired line, whether it meets the
  // read of the entry as the request is raised, the first cycle of the request or the handshake.
  task automatic test_retire_merge_order();
    int set;
    int way;
    int key;
    int macro;
    int tag;
    longint read_before;
    longint first_before;
    longint fire_before;
    set = 57;
    way = 10;
    key = key_of(set, way);
    macro = macro_of(set);
    read_before = seen_retire_read_merge;
    first_before = seen_retire_first_merge;
    fire_before = seen_retire_fire_merge;
    retire_auto = 1'b0;
    mram_if.retry_limit = 3'd0;
    push_write(set, way, random_line(), 1'b1);
    wait_idle();

    fail_every_write(macro, row_of(set, way));
    push_write(set, way, change_words(u_ref.line[key], 8'h18), 1'b0);
    while (!evt_retire[set%MRAM_SUBARRAYS]) tick();
    // the entry is read for the request in the next cycle, which is this write's accept stage
    drive_write(set, way, change_words(u_ref.line[key], 8'h81), 1'b0);
    tick();
    release_ports();
    drive_write(set, way, change_words(u_ref.line[key], 8'h42), 1'b0);
    tick();
    release_ports();
    if (!mram_if.retire_valid) $fatal(1, "no retirement request");
    ticks(4);
    drive_write(set, way, change_words(u_ref.line[key], 8'h24), 1'b0);
    tick();
    release_ports();
    mram_if.retire_ready = 1'b1;
    tick();
    mram_if.retire_ready = 1'b0;
    if (seen_retire_read_merge - read_before != 1 || seen_retire_first_merge - first_before != 1 ||
        seen_retire_fire_merge - fire_before != 1) begin
      $fatal(1, "retirement order test met %0d, %0d and %0d of its cases",
             seen_retire_read_merge - read_before, seen_retire_first_merge - first_before,
             seen_retire_fire_merge - fire_before);
    end
    stop_row_failures(macro);
    wait_idle();
    push_write(set, way, random_line(), 1'b1);
    wait_idle();
    push_read(set, way, tag);
    wait_reads();
    retire_auto = 1'b1;
    mram_if.retry_limit = 3'd3;
    pass("retirement against a merge of its entry");
  endtask

  // Stored and transient bit flips are corrected up to two and reported at three.
  task automatic test_ecc();
    int macro;
    int row;
    int tag;
    int set;
    int key;
    logic [MRAM_ROW_W-1:0] mask;
    set   = 61;
    key   = key_of(set, 9);
    macro = macro_of(set);
    row   = row_of(set, 9);
    push_write(set, 9, random_line(), 1'b1);
    wait_idle();

    mask = '0;
    for (int flips = 1; flips <= 3; flips++) begin
      mask[flips*97] = 1'b1;
      flip_stored(macro, row, mask);
      ticks(2);
      u_ref.status_override[key] = flips < 3 ? ECC_CORRECTED : ECC_UNCORRECTABLE;
      push_read(set, 9, tag);
      wait_reads();
      flip_stored(macro, row, mask);
      ticks(2);
    end
    u_ref.status_override.delete(key);

    // a flip in the check bits
    mask = '0;
    mask[LINE_W+4] = 1'b1;
    flip_stored(macro, row, mask);
    ticks(2);
    u_ref.status_override[key] = ECC_CORRECTED;
    push_read(set, 9, tag);
    wait_reads();

    // an unchanged word holding a stored error is rewritten by a partial write
    mask[LINE_W+4] = 1'b0;
    mask[200] = 1'b1;
    flip_stored(macro, row, mask);
    ticks(2);
    push_write(set, 9, change_words(u_ref.line[key], 8'h01), 1'b0);
    wait_idle();
    push_read(set, 9, tag);
    wait_reads();

    // transient flips on one read only
    for (int flips = 1; flips <= 3; flips++) begin
      mask = '0;
      for (int f = 0; f < flips; f++) mask[f*150+7] = 1'b1;
      flip_next_read(macro, mask);
      u_ref.status_override[key] = flips < 3 ? ECC_CORRECTED : ECC_UNCORRECTABLE;
      push_read(set, 9, tag);
      wait_reads();
      u_ref.status_override.delete(key);
      push_read(set, 9, tag);
      wait_reads();
    end

    // corrected reads from two sub-arrays back to back, while the decoder holds its input
    push_write(set + 1, 9, random_line(), 1'b1);
    wait_idle();
    mask = '0;
    mask[3] = 1'b1;
    mask[300] = 1'b1;
    flip_stored(macro, row, mask);
    ticks(2);
    flip_stored(macro_of(set + 1), row_of(set + 1, 9), mask);
    ticks(2);
    u_ref.status_override[key] = ECC_CORRECTED;
    u_ref.status_override[key_of(set+1, 9)] = ECC_CORRECTED;
    for (int i = 0; i < 8; i++) push_read(set + (i % 2), 9, tag);
    wait_reads();
    push_write(set, 9, random_line(), 1'b1);
    push_write(set + 1, 9, random_line(), 1'b1);
    wait_idle();
    pass("ECC corrected and uncorrectable reads");
  endtask

  // START UNDER A FORWARDED READ STREAM
  // A line of one sub-array stays queued behind a busy macro while it is read in every cycle,
  // and a fill for another sub-array is pushed into that stream. The fill must reach its macro
  // as fast as with no reads, within the port wait at most, and each forwarded read must still
  // answer in two cycles.
  task automatic test_start_under_forwards();
    int read_set;
    int write_set;
    int way;
    int sub;
    int tags[$];
    int issue_delay[2];
    read_set = 120;
    write_set = 121;
    way = 7;
    sub = write_set % MRAM_SUBARRAYS;
    force_busy(macro_of(read_set), 2000);
    push_write(read_set, way, random_line(), 1'b1);
    ticks(4);
    for (int loaded = 0; loaded < 2; loaded++) begin
      longint start;
      int reads;
      bit issued;
      tags.delete();
      reads  = 0;
      issued = 1'b0;
      start  = u_ref.cycle;
      for (int step = 0; step < 12; step++) begin
        if (loaded == 1) begin
          int tag;
          drive_read(read_set, way, tag);
          tags.push_back(tag);
        end
        if (step == 4) begin
          drive_write(write_set, way, random_line(), 1'b1);
          start = u_ref.cycle;
        end
        tick();
        release_ports();
        if (!issued && evt_write[sub]) begin
          issued = 1'b1;
          issue_delay[loaded] = int'(u_ref.cycle - start);
        end
      end
      wait_reads();
      if (!issued) $fatal(1, "fill not issued within 8 cycles (loaded %0d)", loaded);
      foreach (tags[i]) begin
        if (u_ref.last_latency[tags[i]] != FORWARD_LATENCY) begin
          $fatal(1, "forwarded read %0d answered in %0d cycles, expected %0d", i,
                 u_ref.last_latency[tags[i]], FORWARD_LATENCY);
        end
      end
      ticks(60);
    end
    $display("fill command after %0d cycles alone and %0d under a forwarded read in every cycle",
             issue_delay[0], issue_delay[1]);
    if (issue_delay[0] != FILL_ISSUE) begin
      $fatal(1, "unloaded fill command after %0d cycles, expected %0d", issue_delay[0], FILL_ISSUE);
    end
    if (issue_delay[1] > FILL_ISSUE + PORT_WAIT) begin
      $fatal(1, "fill command under forwarded reads after %0d cycles, bound %0d", issue_delay[1],
             FILL_ISSUE + PORT_WAIT);
    end
    if (count_forward == 0) $fatal(1, "no read was forwarded");
    force_busy(macro_of(read_set), 0);
    wait_idle();
    read_all_known();
    pass("engine start under a forwarded read in every cycle");
  endtask

  // A read stream at the macro's full rate of one read every two cycles, to lines of one
  // sub-array, must not hold off that sub-array's writes beyond the bound.
  bit stream_stop;

  task automatic read_stream(input int set, input int lines);
    stream_stop = 1'b0;
    while (!stream_stop) begin
      if (mram_if.rd_space != '0) begin
        int tag;
        drive_read(set + MRAM_SUBARRAYS * int'($urandom % lines), 1, tag);
        tick();
        mram_if.rd_valid = 1'b0;
      end
      tick();
    end
  endtask

  task automatic test_write_under_reads();
    int set;
    int worst;
    set = 70;
    for (int i = 0; i < 4; i++) push_write(set + MRAM_SUBARRAYS * i, 1, random_line(), 1'b1);
    for (int i = 0; i < 4; i++) push_write(set + MRAM_SUBARRAYS * i, 2, random_line(), 1'b1);
    wait_idle();
    worst = 0;
    for (int variant = 0; variant < 6; variant++) begin
      int writes;
      bit full;
      longint reads_before;
      longint start;
      longint finish;
      writes = variant < 4 ? 1 : 4;
      full = variant[0];
      reads_before = reads_done[macro_of(set)];
      fork
        read_stream(set, 4);
        begin
          ticks(30 + variant);
          start = u_ref.cycle;
          for (int i = 0; i < writes; i++) begin
            int key;
            key = key_of(set + MRAM_SUBARRAYS * i, 2);
            push_write(set + MRAM_SUBARRAYS * i, 2, full ? random_line() : change_words(
                       u_ref.line[key], 8'h42), full);
          end
          ticks(2);
          while (mram_if.occupancy != '0 && u_ref.cycle - start < 4 * IDLE_TIMEOUT) tick();
          finish = u_ref.cycle;
          stream_stop = 1'b1;
        end
      join
      wait_idle();
      $display("%0d %s write(s) under a read stream: %0d cycles, %0d reads served meanwhile",
               writes, full ? "full" : "partial", finish - start, reads_done[macro_of(set
               )] - reads_before);
      if (finish - start > longint'(writes * WRITE_BOUND)) begin
        $fatal(1, "writes under a read stream took %0d cycles, bound %0d", finish - start,
               writes * WRITE_BOUND);
      end
      if (reads_done[macro_of(set)] - reads_before < (finish - start) / 8) begin
        $fatal(1, "the read stream stalled");
      end
      if (writes == 1 && int'(finish - start) > worst) worst = int'(finish - start);
    end
    read_all_known();
    $display("write under a read stream: worst single write %0d cycles, bound %0d", worst,
             WRITE_BOUND);
    pass("write under a continuous read stream");
  endtask

  // RANDOM TRAFFIC
  bit traffic_stop;

  task automatic random_traffic(input int cycles, input int read_keys[$], input int write_keys[$],
                                input int read_pct, input int write_pct, input bit inject);
    int failing_macro;
    int failing_until;
    failing_macro = -1;
    failing_until = 0;
    traffic_stop  = 1'b0;
    for (int c = 0; c < cycles && !traffic_stop; c++) begin
      if (int'($urandom % 100) < read_pct && mram_if.rd_space != '0) begin
        int key;
        int tag;
        key = read_keys[$urandom%read_keys.size()];
        if (u_ref.known(
                key
            ) && !(mram_if.retire_valid && key == key_of(
                int'(mram_if.retire_set), int'(mram_if.retire_way)
            ))) begin
          drive_read(set_of_key(key), way_of_key(key), tag);
        end
      end
      if (int'($urandom % 100) < write_pct && mram_if.wr_space != '0) begin
        int key;
        key = write_keys[$urandom%write_keys.size()];
        if (!u_ref.known(key) || $urandom % 4 == 0) begin
          drive_write(set_of_key(key), way_of_key(key), random_line(), 1'b1);
        end else begin
          drive_write(set_of_key(key), way_of_key(key), change_words(
                      u_ref.line[key], 8'($urandom) & 8'($urandom)), 1'b0);
        end
      end
      if (inject) begin
        int pick;
        pick = int'($urandom % 1000);
        if (pick < 4) begin
          force_busy(BANK * 8 + int'($urandom % MRAM_SUBARRAYS), 1 + $urandom % 80);
        end else if (pick < 7) begin
          fail_next_writes(BANK * 8 + int'($urandom % MRAM_SUBARRAYS), 1 + $urandom % 2);
        end else if (pick < 8 && failing_macro < 0) begin
          int key;
          key = write_keys[$urandom%write_keys.size()];
          failing_macro = macro_of(set_of_key(key));
          fail_every_write(failing_macro, row_of(set_of_key(key), way_of_key(key)));
          failing_until = c + 400;
        end
        if (failing_macro >= 0 && c >= failing_until) begin
          stop_row_failures(failing_macro);
          failing_macro = -1;
        end
      end
      tick();
      release_ports();
    end
    if (failing_macro >= 0) stop_row_failures(failing_macro);
  endtask

  task automatic test_random(input int seed, input int cycles, input int key_count,
                             input int write_pct, input int retry_limit);
    int keys[$];
    void'($urandom(seed));
    for (int i = 0; i < key_count; i++) begin
      keys.push_back(key_of(200 + int'($urandom % 24), int'($urandom % MRAM_WAYS)));
    end
    retire_auto = 1'b1;
    retire_delay_max = 30;
    mram_if.retry_limit = 3'(retry_limit);
    random_traffic(cycles, keys, keys, 45, write_pct, 1'b1);
    wait_idle();
    for (int s = 0; s < MRAM_SUBARRAYS; s++) fail_next_writes(BANK * 8 + s, 0);
    foreach (keys[i]) begin
      int tag;
      if (u_ref.known(keys[i])) push_read(set_of_key(keys[i]), way_of_key(keys[i]), tag);
    end
    wait_reads();
    mram_if.retry_limit = 3'd3;
    pass($sformatf(
         "random traffic seed %0d, %0d cycles, %0d rows, writes %0d%%, retry limit %0d",
         seed,
         cycles,
         key_count,
         write_pct,
         retry_limit
         ));
  endtask

  // Reset with writes queued and reads in flight, then a read and a write in the first
  // cycle after reset. Rows written before the traffic keep their contents.
  task automatic test_reset_mid_traffic(input int seed);
    int old_keys[$];
    int new_keys[$];
    int tag;
    line_t first_line;
    void'($urandom(seed));
    for (int i = 0; i < 12; i++) begin
      int key;
      key = key_of(300 + i, i % MRAM_WAYS);
      old_keys.push_back(key);
      push_write(set_of_key(key), way_of_key(key), random_line(), 1'b1);
    end
    for (int i = 0; i < 12; i++) new_keys.push_back(key_of(400 + (i % 8), i));
    foreach (new_keys[i])
      push_write(set_of_key(new_keys[i]), way_of_key(new_keys[i]), random_line(), 1'b1);
    wait_idle();

    fork
      begin
        int reads_keys[$];
        reads_keys = old_keys;
        foreach (new_keys[i]) reads_keys.push_back(new_keys[i]);
        random_traffic(100_000, reads_keys, new_keys, 50, 40, 1'b0);
      end
      begin
        ticks(200);
        while (mram_if.occupancy < 5'd3 || u_ref.outstanding() < 2) tick();
        $display("[%0d] reset with %0d entries queued and %0d reads in flight", u_ref.cycle,
                 mram_if.occupancy, u_ref.outstanding());
        rst_n = 1'b0;
        traffic_stop = 1'b1;
      end
    join
    release_ports();
    for (int i = 0; i < 5; i++) begin
      tick();
      if (mram_if.rd_space != '0 || mram_if.wr_space != '0) $fatal(1, "space offered in reset");
    end
    foreach (new_keys[i]) u_ref.forget(new_keys[i]);

    // first cycle after reset
    rst_n = 1'b1;
    #1;
    if (mram_if.rd_space == '0 || mram_if.wr_space == '0) $fatal(1, "no space after reset");
    first_line = random_line();
    drive_read(set_of_key(old_keys[0]), way_of_key(old_keys[0]), tag);
    drive_write(set_of_key(new_keys[0]), way_of_key(new_keys[0]), first_line, 1'b1);
    tick();
    release_ports();
    wait_reads();
    foreach (old_keys[i]) push_read(set_of_key(old_keys[i]), way_of_key(old_keys[i]), tag);
    wait_idle();
    push_read(set_of_key(new_keys[0]), way_of_key(new_keys[0]), tag);
    wait_reads();
    pass("reset in mid-traffic and access in the first cycle after it");
  endtask

  // SEQUENCE
  initial begin
    clear_all();
    tests_passed = 0;
    next_tag = 0;
    retire_auto = 1'b1;
    retire_delay_max = 10;
    traffic_stop = 1'b0;
    rst_n = 1'b0;
    mram_if.rd_valid = 1'b0;
    mram_if.wr_valid = 1'b0;
    mram_if.rd_set = '0;
    mram_if.rd_way = '0;
    mram_if.rd_tag = '0;
    mram_if.wr_set = '0;
    mram_if.wr_way = '0;
    mram_if.wr_data = '0;
    mram_if.wr_full = 1'b0;
    mram_if.threshold = 5'd12;
    mram_if.retry_limit = 3'd3;
    ticks(5);
    rst_n = 1'b1;
    #1;

    // a write and a read in the first cycle out of reset
    drive_write(1, 1, random_line(), 1'b1);
    tick();
    release_ports();
    wait_idle();

    test_latency();
    test_back_to_back();
    test_read_write_race();
    test_merge_race();
    test_busy_read_then_fill();
    test_threshold();
    test_compare_skip();
    test_verify_retry();
    test_retire(3);
    test_retire(0);
    test_retire(1);
    test_forward_merge_order();
    test_start_merge_order();
    test_retire_merge_order();
    test_start_under_forwards();
    test_ecc();
    test_write_under_reads();
    test_random(1, 20_000, 16, 35, 3);
    test_random(7, 20_000, 40, 35, 3);
    test_random(23, 30_000, 8, 35, 3);
    test_random(11, 30_000, 48, 8, 3);
    test_random(31, 20_000, 24, 20, 1);
    test_reset_mid_traffic(5);
    test_random(99, 10_000, 24, 35, 2);

    $display(
        "%0d tests, %0d responses (%0d clean, %0d corrected, %0d uncorrectable), %0d retirements",
        tests_passed, u_ref.responses, u_ref.status_counts[0], u_ref.status_counts[1],
        u_ref.status_counts[2], u_ref.retirements);
    $display(
        "events: %0d array writes, %0d dropped, %0d verify failures, %0d retired, %0d forwarded",
        count_write, count_skip, count_verify_fail, count_retire, count_forward);
    if (count_corrected != u_ref.status_counts[ECC_CORRECTED] ||
        count_uncorrectable != u_ref.status_counts[ECC_UNCORRECTABLE]) begin
      $fatal(1, "ECC events disagree with the response status counts");
    end
    if (count_retire != u_ref.retirements) $fatal(1, "retire events disagree with retirements");
    $display("TEST PASSED");
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on BLKSEQ */
