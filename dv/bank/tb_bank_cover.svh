// COVER: FULL TABLES
// Slow memory fills or drains the bank's tables one at a time. The scoreboard checks every
// response, and the lines are read back at the end.

  task automatic restore_memory();
    /*verilator no_inline_task*/
    tb_bank_pkg::fill_latency_min = 20;
    tb_bank_pkg::fill_latency_max = 60;
    tb_bank_pkg::done_latency_min = 4;
    tb_bank_pkg::done_latency_max = 40;
    tb_bank_pkg::rd_ready_percent = 80;
    tb_bank_pkg::wr_ready_percent = 80;
  endtask

  // Sixteen loads of new lines in different sets against fills of 300 cycles.
  task automatic cover_mshr_full(ref line_t every[$]);
    /*verilator no_inline_task*/
    int unsigned reads_before = tb_bank_pkg::total_reads;
    tb_bank_pkg::fill_latency_min = 300;
    tb_bank_pkg::fill_latency_max = 400;
    for (int core = 0; core < NUM_CORES; core++)
      for (int i = 0; i < 4; i++) begin
        line_t line = make_line(4 * core + i, 1100 + i);
        every.push_back(line);
        push_kind(core, OP_LOAD, line);
      end
    wait_all();
    restore_memory();
    expect_that(tb_bank_pkg::total_reads - reads_before == 16, $sformatf(
                "cover_mshr_full: %0d memory reads for 16 new lines",
                tb_bank_pkg::total_reads - reads_before));
  endtask

  // Core 0 stores four new lines, and the other cores store the same lines while the fills are
  // out, so twelve requests wait in replay behind the MSHRs.
  task automatic cover_replay_full(ref line_t every[$]);
    /*verilator no_inline_task*/
    int unsigned responses_before = responses;
    line_t lines[4];
    tb_bank_pkg::fill_latency_min = 300;
    tb_bank_pkg::fill_latency_max = 400;
    foreach (lines[i]) begin
      lines[i] = make_line(2 + 4 * i, 1200);
      every.push_back(lines[i]);
      push_kind(0, OP_STORE, lines[i]);
    end
    tick(40);
    for (int core = 1; core < NUM_CORES; core++)
      foreach (lines[i]) push_kind(core, OP_STORE, lines[i]);
    wait_all();
    restore_memory();
    expect_that(responses - responses_before >= 16, $sformatf(
                "cover_replay_full: %0d responses to 16 stores", responses - responses_before));
  endtask

  // Two MRAM ways per set hold dirty lines. New loads then evict those of sets 0 to 14 while
  // memory takes no write, and once it does, every write response is held back for 800 cycles.
  // A request leaves one eviction entry spare, so cleans by set/way of set 15 take the last one.
  task automatic cover_evictions(ref line_t every[$]);
    /*verilator no_inline_task*/
    int unsigned writes_before;
    int unsigned last_set = SETS < 16 ? SETS - 1 : 15;
    foreach (cfg.mram_way_mask[core]) cfg.mram_way_mask[core] = 12'b0000_0000_0011;
    for (int unsigned set = 0; set <= last_set; set++)
      for (int tag = 1; tag <= 2; tag++) begin
        line_t line = make_line(set, 1300 + tag);
        int core = (int'(set) + tag) % NUM_CORES;
        every.push_back(line);
        push_kind(core, OP_LOAD, line);
        push_kind(core, OP_STORE, line);
        push_kind(core, OP_EVICT, line);
      end
    wait_all();

    writes_before = tb_bank_pkg::total_writes;
    tb_bank_pkg::wr_ready_percent = 0;
    tb_bank_pkg::done_latency_min = 800;
    tb_bank_pkg::done_latency_max = 900;
    for (int unsigned set = 0; set < last_set; set++)
      for (int tag = 3; tag <= 4; tag++) begin
        line_t line = make_line(set, 1300 + tag);
        every.push_back(line);
        push_kind((int'(set) + tag) % NUM_CORES, OP_LOAD, line);
      end
    tick(200);
    fork
      begin
        longint unsigned accepted, done;
        for (int way = SRAM_WAYS; way < SRAM_WAYS + 2; way++)
          run_maint(MAINT_CLEAN_SET_WAY, last_set, way, make_line(last_set, 1301), accepted,
                    done);
      end
      begin
        tick(200);
        tb_bank_pkg::wr_ready_percent = 100;
      end
    join
    wait_all();
    restore_memory();
    foreach (cfg.mram_way_mask[core]) cfg.mram_way_mask[core] = '1;
    expect_that(tb_bank_pkg::total_writes - writes_before >= 2 * last_set, $sformatf(
                "cover_evictions: %0d memory writes for %0d dirty victims",
                tb_bank_pkg::total_writes - writes_before, 2 * last_set));
  endtask

  // Eight lines of one filter set are each held by a core, and four new lines of the set are
  // read while no core answers a snoop, so four back-invalidations wait at once.
  task automatic cover_backinv_full(ref line_t every[$]);
    /*verilator no_inline_task*/
    int unsigned snoops_before;
    int unsigned filter_sets = SETS / SF_SETS_DIVISOR;
    evict_all();
    for (int i = 0; i < 8; i++) begin
      line_t line = make_line(1 + filter_sets * (i % 4), 1400 + i / 4);
      every.push_back(line);
      push_kind(i % NUM_CORES, OP_LOAD, line);
    end
    wait_all();

    snoops_before = snoops;
    answer_hold = '1;
    for (int core = 0; core < NUM_CORES; core++) begin
      line_t line = make_line(1 + filter_sets * core, 1410);
      every.push_back(line);
      push_kind(core, OP_LOAD, line);
    end
    tick(300);
    answer_hold = '0;
    wait_all();
    expect_that(snoops - snoops_before >= 4, $sformatf(
                "cover_backinv_full: %0d snoops for four back-invalidations",
                snoops - snoops_before));
  endtask

  // COVER: MERGES AND PREFETCHES
  // Core 0 misses on a line, and two demand reads and a prefetch of the same line follow while
  // the fill is out. A prefetch of a new line and of a resident line follow. With every MRAM way
  // masked, reads fill SRAM.
  task automatic cover_merges(ref line_t every[$]);
    /*verilator no_inline_task*/
    for (int sram = 0; sram < 2; sram++) begin
      line_t line = make_line(7, 1500 + sram);
      line_t fresh = make_line(11, 1510 + sram);
      int unsigned reads_before;
      if (sram) foreach (cfg.mram_way_mask[core]) cfg.mram_way_mask[core] = '0;
      every.push_back(line);
      every.push_back(fresh);
      tb_bank_pkg::fill_latency_min = 300;
      tb_bank_pkg::fill_latency_max = 400;
      reads_before = memory_reads(line);
      push_kind(0, OP_LOAD, line);
      tick(30);
      push_kind(1, OP_LOAD, line);
      push_kind(2, OP_LOAD, line);
      send_prefetch(3, line);
      wait_all();
      wait_credits();
      expect_that(memory_reads(line) == reads_before + 1, $sformatf(
                  "cover_merges: %0d memory reads of %h for three reads and a prefetch",
                  memory_reads(line) - reads_before, line));
      restore_memory();
      send_prefetch(3, fresh);
      wait_credits();
      tick(200);
      send_prefetch(3, line);
      wait_credits();
      tick(200);
      evict_all();
      foreach (cfg.mram_way_mask[core]) cfg.mram_way_mask[core] = '1;
    end
  endtask

  // COVER: MISSES IN ONE WAY
  // Every core may allocate in one way only, so a new line of a set pushes the last one out
  // while cores still hold it. SRAM is masked for the atomic and the WriteBack, so both fill
  // MRAM, and MRAM is masked for the CleanUnique, so it fills SRAM.
  task automatic one_way(input bit mram);
    /*verilator no_inline_task*/
    foreach (cfg.sram_way_mask[core]) cfg.sram_way_mask[core] = mram ? 4'b0000 : 4'b0001;
    foreach (cfg.mram_way_mask[core]) cfg.mram_way_mask[core] = mram ? 12'b0000_0000_0001 : '0;
  endtask

  task automatic cover_one_way(ref line_t every[$]);
    /*verilator no_inline_task*/
    line_t x, y, z;
    op_t op;
    int unsigned responses_before;

    one_way(1);
    x = make_line(9, 1600);
    y = make_line(9, 1601);
    z = make_line(9, 1602);
    every.push_back(x);
    every.push_back(y);
    every.push_back(z);
    do_op(1, OP_STORE, x);
    do_op(2, OP_STORE, y);
    do_op(1, OP_EVICT, x);
    op = new_op(OP_ATOMIC, z);
    op.amo = AMO_XOR;
    op.size64 = 1;
    op.offset = 16;
    push(3, op);
    wait_core(3);
    evict_all();

    one_way(0);
    x = make_line(10, 1610);
    y = make_line(10, 1611);
    every.push_back(x);
    every.push_back(y);
    do_op(0, OP_LOAD, x);
    do_op(1, OP_LOAD, x);
    do_op(2, OP_LOAD, y);
    responses_before = responses;
    push_kind(1, OP_STORE, x);
    push_kind(0, OP_STORE, x);
    wait_all();
    expect_that(responses - responses_before == 2, $sformatf(
                "cover_one_way: %0d responses to two stores", responses - responses_before));
    expect_that(state_of(0, x) == ST_M || state_of(1, x) == ST_M,
                "cover_one_way: neither store left its core in M");
    evict_all();
    foreach (cfg.sram_way_mask[core]) cfg.sram_way_mask[core] = '1;
    foreach (cfg.mram_way_mask[core]) cfg.mram_way_mask[core] = '1;
  endtask

  task automatic test_cover();
    /*verilator no_inline_task*/
    line_t every[$];
    send_percent = 100;
    cover_mshr_full(every);
    evict_all();
    cover_replay_full(every);
    evict_all();
    cover_evictions(every);
    evict_all();
    cover_backinv_full(every);
    evict_all();
    cover_merges(every);
    cover_one_way(every);
    read_back(every);
    evict_all();
  endtask
