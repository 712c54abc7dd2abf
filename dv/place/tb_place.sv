// Unit testbench of the placement predictor, checked against the reference model.
// Testbench state is updated in place from the clocked process.
/* verilator lint_off BLKSEQ */
module tb_place;

  import bt_pkg::*;
  import bt_ref_place_pkg::*;

  localparam longint QUIET_CYCLES = 64;  // no acceptance and no update at_start entries are read
  localparam longint DRAIN_LIMIT = 50_000;
  localparam longint TRAFFIC_LIMIT = 400_000;
  localparam int PRED_SETTLE_CYCLES = 16;
  localparam int SLICE_LSB = SIG_INDEX_W - CORE_W;
  localparam int SLICE_ENTRIES = PLACE_ENTRIES / NUM_CORES;

  // CLOCK AND RESET
  logic clk = 0;
  logic rst_n = 0;

  always #1 clk = ~clk;

  // DEVICE
  place_cfg_t                              cfg;
  logic            [            2:0][31:0] pred_data;

  logic            [  NUM_BANKS-1:0]       event_valid;
  logic            [  NUM_BANKS-1:0]       event_ready;
  place_event_t                            event_data     [NUM_BANKS];
  logic            [  NUM_BANKS-1:0]       update_valid;
  logic            [SIG_INDEX_W-1:0]       update_index   [NUM_BANKS];
  place_decision_t                         update_decision[NUM_BANKS];

  bt_place_if place_if[NUM_BANKS] ();

  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank
    assign place_if[b].event_valid = event_valid[b];
    assign place_if[b].event_data = event_data[b];
    assign event_ready[b] = place_if[b].event_ready;
    assign update_valid[b] = place_if[b].update_valid;
    assign update_index[b] = place_if[b].update_index;
    assign update_decision[b] = place_if[b].update_decision;
  end

  bt_place u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .place_if(place_if),
      .cfg(cfg),
      .pred_data(pred_data)
  );

  bt_tb_watchdog #(.MAX_CYCLES(3_000_000)) u_watchdog (.clk(clk));

  // TEST STATE
  string test_name;
  int trace_index = -1;  // +TRACE_INDEX=n prints every event of entry n
  longint cycle = 0;
  bt_ref_place model;

  place_event_t bank_q[NUM_BANKS][$];  // events still to offer, head on the interface
  bit offering[NUM_BANKS];
  int valid_percent;  // chance that an idle bank offers its next event in a cycle
  longint unsigned queued[NUM_BANKS];
  longint unsigned accepted[NUM_BANKS];
  longint unsigned slice_accepts[NUM_CORES];
  longint last_activity;
  int rr_first[NUM_CORES];  // bank the slice looks at first
  int passed_over[NUM_BANKS];  // events the bank's slice took from other banks while it waited
  int worst_wait = 0;

  place_decision_t bank_copy[NUM_BANKS][PLACE_ENTRIES];
  logic [SIG_INDEX_W+2:0] update_log[NUM_BANKS][$];
  longint unsigned updates;

  function automatic void fail_now(input string message);
    bt_tb_pkg::check(0, message);
    bt_tb_pkg::report(test_name);
    $fatal(1, "%s: stopped at cycle %0d", test_name, cycle);
  endfunction

  function automatic int slice_of(input place_event_t event_in);
    return int'(event_in.sig_index[SLICE_LSB+:CORE_W]);
  endfunction

  function automatic void clear_state();
    model.reset();
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_q[b].delete();
      offering[b] = 0;
      queued[b]   = 0;
      accepted[b] = 0;
      update_log[b].delete();
      foreach (bank_copy[b][i]) bank_copy[b][i] = '0;
    end
    foreach (slice_accepts[s]) slice_accepts[s] = 0;
    foreach (passed_over[b]) passed_over[b] = 0;
    updates = 0;
  endfunction

  function automatic void show_event(input int bank, input place_event_t event_in);
    logic [2:0][31:0] words;
    words = model.pred_data(int'(event_in.sig_index));
    $display(
        "trace %0d: bank %0d entry %0d eviction %0d write %0d reuse %0d reused %0d -> %h %h %h",
        cycle, bank, event_in.sig_index, event_in.eviction, event_in.is_write, event_in.reuse,
        event_in.reused, words[0], words[1], words[2]);
  endfunction

  // BANK SIDE
  // Acceptances are applied to the model first, then updates are checked against it, so an
  // update can name a decision reached in the same cycle.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) offering[b] = 0;
      foreach (rr_first[c]) rr_first[c] = 0;
      event_valid <= '0;
    end else begin
      bit [NUM_CORES-1:0] taken;

      // acceptance
      taken = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if ($isunknown(event_ready[b])) fail_now($sformatf("bank %0d: event_ready unknown", b));
        if (event_valid[b] && event_ready[b]) begin
          int slice;
          slice = slice_of(event_data[b]);
          bt_tb_pkg::check(!taken[slice], $sformatf(
                           "cycle %0d: two events accepted for slice %0d", cycle, slice));
          for (int step = 0; step < (b - rr_first[slice] + NUM_BANKS) % NUM_BANKS; step++) begin
            int other;
            other = (rr_first[slice] + step) % NUM_BANKS;
            bt_tb_pkg::check(
                !(event_valid[other] && slice_of(event_data[other]) == slice), $sformatf(
                "cycle %0d: slice %0d took bank %0d ahead of bank %0d", cycle, slice, b, other));
          end
          rr_first[slice] = (b + 1) % NUM_BANKS;
          taken[slice] = 1;
          model.apply(event_data[b], cfg);
          if (int'(event_data[b].sig_index) == trace_index) show_event(b, event_data[b]);
          accepted[b]++;
          slice_accepts[slice]++;
          void'(bank_q[b].pop_front());
          offering[b]   = 0;
          last_activity = cycle;
        end
      end

      // fairness
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (event_valid[b] && !event_ready[b]) begin
          if (taken[slice_of(event_data[b])]) passed_over[b]++;
          worst_wait = passed_over[b] > worst_wait ? passed_over[b] : worst_wait;
          bt_tb_pkg::check(
              passed_over[b] < NUM_BANKS, $sformatf(
              "cycle %0d: bank %0d passed over %0d times by its slice", cycle, b, passed_over[b]));
        end else begin
          passed_over[b] = 0;
        end
      end

      // decision updates
      for (int b = 0; b < NUM_BANKS; b++) begin
        if ($isunknown(update_valid[b])) fail_now($sformatf("bank %0d: update_valid unknown", b));
        if (update_valid[b]) begin
          int index;
          if ($isunknown({update_index[b], update_decision[b]})) begin
            fail_now($sformatf("bank %0d: update with unknown bits", b));
          end
          index = int'(update_index[b]);
          bank_copy[b][index] = update_decision[b];
          update_log[b].push_back({update_index[b], update_decision[b]});
          if (b == 0) begin
            updates++;
            bt_tb_pkg::check(model.decision_was_seen(index, update_decision[b]), $sformatf(
                             "cycle %0d: update of entry %0d to %b, which the model never had",
                             cycle,
                             index,
                             update_decision[b]
                             ));
          end
          last_activity = cycle;
        end
      end

      // offers
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (!offering[b] && bank_q[b].size() > 0 && $urandom_range(99) < valid_percent) begin
          offering[b] = 1;
          event_data[b] <= bank_q[b][0];
        end
        if (!offering[b]) event_data[b] <= place_event_t'($urandom);
      end
      event_valid <= {offering[3], offering[2], offering[1], offering[0]};
    end
  end

  // EVENTS
  function automatic place_event_t access_event(input int index, input bit is_write,
                                                input reuse_e reuse);
    place_event_t event_out;
    event_out.sig_index = SIG_INDEX_W'(index);
    event_out.eviction = 0;
    event_out.is_write = is_write;
    event_out.reuse = reuse;
    event_out.reused = 1'($urandom);  // ignored on accesses
    return event_out;
  endfunction

  function automatic place_event_t eviction_event(input int index, input bit reused);
    place_event_t event_out;
    event_out.sig_index = SIG_INDEX_W'(index);
    event_out.eviction = 1;
    event_out.is_write = 1'($urandom);  // ignored on evictions
    event_out.reuse = reuse_e'($urandom_range(2));
    event_out.reused = reused;
    return event_out;
  endfunction

  function automatic reuse_e random_reuse();
    return reuse_e'($urandom_range(2));  // short, medium or long
  endfunction

  // An access or an eviction, with the given percentages
  function automatic place_event_t random_event(input int index, input int eviction_percent,
                                                input int write_percent);
    if ($urandom_range(99) < eviction_percent) return eviction_event(index, 1'($urandom));
    return access_event(index, $urandom_range(99) < write_percent, random_reuse());
  endfunction

  function automatic void push(input int bank, input place_event_t event_in);
    bank_q[bank].push_back(event_in);
    queued[bank]++;
  endfunction

  function automatic int pick(input int pool[$]);
    return pool[$urandom_range(pool.size()-1)];
  endfunction

  function automatic void random_pool(output int pool[$], input int size);
    pool.delete();
    if (size >= PLACE_ENTRIES) begin
      for (int i = 0; i < PLACE_ENTRIES; i++) pool.push_back(i);
    end else begin
      for (int i = 0; i < size; i++) pool.push_back($urandom_range(PLACE_ENTRIES - 1));
    end
  endfunction

  // Random traffic from every bank over a pool of entries
  function automatic void gen_random(input int per_bank, input int pool[$],
                                     input int eviction_percent, input int write_percent);
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int n = 0; n < per_bank; n++) begin
        push(b, random_event(pick(pool), eviction_percent, write_percent));
      end
    end
  endfunction

  // Every bank sends runs of events to one entry, so that the four banks meet on it in the
  // same cycles and one slice sees back-to-back events to the entry.
  function automatic void gen_same_entry(input int per_bank, input int run_length,
                                         input int eviction_percent, input int write_percent);
    int index;
    for (int n = 0; n < per_bank; n++) begin
      if (n % run_length == 0) index = $urandom_range(PLACE_ENTRIES - 1);
      for (int b = 0; b < NUM_BANKS; b++) begin
        push(b, random_event(index, eviction_percent, write_percent));
      end
    end
  endfunction

  // Every bank sends to one slice, to a few entries of it
  function automatic void gen_same_slice(input int per_bank, input int entries);
    int pool  [$];
    int slice;
    slice = $urandom_range(NUM_CORES - 1);
    for (int i = 0; i < entries; i++) begin
      pool.push_back(slice * SLICE_ENTRIES + $urandom_range(SLICE_ENTRIES - 1));
    end
    gen_random(per_bank, pool, 10, 40);
  endfunction

  // Runs of evictions with and without reuse, long enough to saturate the dead counter both
  // ways, mixed with a few accesses
  function automatic void gen_dead(input int per_bank, input int pool[$]);
    for (int b = 0; b < NUM_BANKS; b++) begin
      int n;
      n = 0;
      while (n < per_bank) begin
        int index;
        int length;
        bit reused;
        index  = pick(pool);
        length = $urandom_range(1, 7);
        reused = 1'($urandom);
        for (int k = 0; k < length && n < per_bank; k++, n++) begin
          if ($urandom_range(9) == 0) push(b, access_event(index, 1'($urandom), random_reuse()));
          else push(b, eviction_event(index, reused));
        end
      end
    end
  endfunction

  // Accesses of one kind and reuse, for the class and ratio-test boundaries
  function automatic void gen_uniform(input int per_bank, input int pool[$], input int kind,
                                      input reuse_e reuse);
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int n = 0; n < per_bank; n++) begin
        bit is_write;
        case (kind)
          0: is_write = 0;
          1: is_write = 1;
          default: is_write = 1'($urandom);
        endcase
        push(b, access_event(pick(pool), is_write, reuse));
      end
    end
  endfunction

  // CONFIGURATION
  function automatic void random_energy();
    cfg.e_sram_rd = 16'($urandom_range(1, 400));
    cfg.e_sram_wr = 16'($urandom_range(1, 400));
    cfg.e_mram_rd = 16'($urandom_range(1, 400));
    cfg.e_mram_wr = 16'($urandom_range(100, 1500));
    cfg.e_tag_rd  = 16'($urandom_range(0, 40));
    cfg.e_tag_wr  = 16'($urandom_range(0, 40));
    cfg.e_mem_rd  = 16'($urandom_range(500, 4000));
    cfg.e_mem_wr  = 16'($urandom_range(500, 4000));
  endfunction

  function automatic void random_increments(input int low, input int high);
    cfg.inc_ro = 8'($urandom_range(low, high));
    cfg.inc_wo = 8'($urandom_range(low, high));
    cfg.inc_rw = 8'($urandom_range(low, high));
  endfunction

  function automatic void show_cfg(input string phase);
    $display("%s %s: window %0d inc %0d %0d %0d energy %0d %0d %0d %0d %0d %0d %0d %0d", test_name,
             phase, cfg.window, cfg.inc_ro, cfg.inc_wo, cfg.inc_rw, cfg.e_sram_rd, cfg.e_sram_wr,
             cfg.e_mram_rd, cfg.e_mram_wr, cfg.e_tag_rd, cfg.e_tag_wr, cfg.e_mem_rd, cfg.e_mem_wr);
  endfunction

  // PHASES
  task automatic tick(input int cycles = 1);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic apply_reset(input int cycles = 8);
    @(posedge clk);
    rst_n <= 0;
    tick(cycles);
    clear_state();
    rst_n <= 1;
    last_activity = cycle;
  endtask

  // Offer every queued event, then wait until the predictor has been quiet for QUIET_CYCLES
  task automatic drain(input string phase);
    longint start;
    longint unsigned at_start[NUM_CORES];
    start = cycle;
    at_start = slice_accepts;
    while (bank_q[0].size() + bank_q[1].size() + bank_q[2].size() + bank_q[3].size() > 0) begin
      tick();
      if (cycle - start > TRAFFIC_LIMIT) begin
        fail_now($sformatf(
                 "%s: events still waiting after %0d cycles (accepted %0d %0d %0d %0d)",
                 phase,
                 TRAFFIC_LIMIT,
                 accepted[0],
                 accepted[1],
                 accepted[2],
                 accepted[3]
                 ));
      end
    end
    $display("%s %s: %0d cycles, events per slice %0d %0d %0d %0d", test_name, phase,
             cycle - start, slice_accepts[0] - at_start[0], slice_accepts[1] - at_start[1],
             slice_accepts[2] - at_start[2], slice_accepts[3] - at_start[3]);
    start = cycle;
    while (cycle - last_activity < QUIET_CYCLES) begin
      tick();
      if (cycle - start > DRAIN_LIMIT) begin
        fail_now($sformatf("%s: decision updates still flowing after %0d cycles", phase, DRAIN_LIMIT
                 ));
      end
    end
  endtask

  // Every event was taken once, every bank saw the same updates, every bank copy holds the
  // model's decision, and PRED_DATA of every entry equals the model.
  task automatic check_entries(input string phase);
    int decision_errors;
    int data_errors;
    for (int b = 0; b < NUM_BANKS; b++) begin
      bt_tb_pkg::check(
          accepted[b] == queued[b], $sformatf(
          "%s: bank %0d had %0d events accepted of %0d offered", phase, b, accepted[b], queued[b]));
    end
    bt_tb_pkg::check(model.applied == queued[0] + queued[1] + queued[2] + queued[3], $sformatf(
                     "%s: the model applied %0d events", phase, model.applied));

    for (int b = 1; b < NUM_BANKS; b++) begin
      int mismatch;
      mismatch = -1;
      for (int k = 0; k < update_log[0].size() && k < update_log[b].size(); k++) begin
        if (mismatch < 0 && update_log[0][k] != update_log[b][k]) mismatch = k;
      end
      bt_tb_pkg::check(update_log[b].size() == update_log[0].size() && mismatch < 0, $sformatf(
                       "%s: bank %0d got %0d updates, bank 0 got %0d, first difference at %0d",
                       phase,
                       b,
                       update_log[b].size(),
                       update_log[0].size(),
                       mismatch
                       ));
    end

    decision_errors = 0;
    for (int i = 0; i < PLACE_ENTRIES; i++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (bank_copy[b][i] != model.decision(i)) begin
          decision_errors++;
          if (decision_errors <= 10) begin
            bt_tb_pkg::check(0, $sformatf(
                             "%s: bank %0d copy of entry %0d is %b, the model decision is %b",
                             phase,
                             b,
                             i,
                             bank_copy[b][i],
                             model.decision(
                                 i
                             )
                             ));
          end
        end
      end
    end
    bt_tb_pkg::check(decision_errors == 0, $sformatf(
                     "%s: %0d bank copies differ", phase, decision_errors));

    data_errors = 0;
    for (int i = 0; i < PLACE_ENTRIES; i++) begin
      string diff;
      @(posedge clk);
      cfg.debug_index <= SIG_INDEX_W'(i);
      tick(PRED_SETTLE_CYCLES);
      @(negedge clk);
      diff = pred_data_diff(pred_data, model.pred_data(i));
      if (diff != "") begin
        data_errors++;
        if (data_errors <= 10) begin
          bt_tb_pkg::check(0, $sformatf(
                           "%s: PRED_DATA of entry %0d (seen/expected):%s", phase, i, diff));
        end
      end
    end
    bt_tb_pkg::check(data_errors == 0, $sformatf(
                     "%s: %0d entries differ in PRED_DATA", phase, data_errors));
    $display("%s %s: %0d updates, %0d entries trained, %0d decision and %0d PRED_DATA mismatches",
             test_name, phase, updates, trained_entries(), decision_errors, data_errors);
    for (int b = 0; b < NUM_BANKS; b++) update_log[b].delete();
  endtask

  function automatic int trained_entries();
    int count;
    count = 0;
    for (int i = 0; i < PLACE_ENTRIES; i++) if (model.entries[i].trained) count++;
    return count;
  endfunction

  task automatic phase(input string name);
    show_cfg(name);
    drain(name);
    check_entries(name);
  endtask

  // MODEL SELF-CHECK
  // Worked cases whose results were computed by hand from the rules, so that a slip in the
  // model cannot pass as agreement with the design.
  function automatic void expect_entry(input string what, input place_entry_t entry,
                                       input int sram_weight, input int mram_weight, input int dead,
                                       input bit trained, input int accesses, input int sram_sum,
                                       input int mram_sum);
    bt_tb_pkg::check(
        entry.sram_weight == sram_weight && entry.mram_weight == mram_weight &&
        entry.dead == dead && entry.trained == trained && entry.accesses == accesses &&
        entry.sram_sum == sram_sum && entry.mram_sum == mram_sum,
        $sformatf(
        "model self-check, %s: weights %0d %0d dead %0d trained %0d accesses %0d sums %0d %0d",
        what,
        entry.sram_weight,
        entry.mram_weight,
        entry.dead,
        entry.trained,
        entry.accesses,
        entry.sram_sum,
        entry.mram_sum
        ));
  endfunction

  function automatic void model_self_check();
    place_cfg_t   worked;
    place_entry_t entry;

    // 20 short reads: S 3600, M 1600, read-only test 3600 + 112 + 56 > 1600 raises MRAM by 1
    worked = default_cfg();
    entry  = '0;
    for (int n = 0; n < 20; n++) entry = train(entry, access_event(0, 0, REUSE_SHORT), worked);
    expect_entry("read-only window", entry, 1, 0, 0, 1, 0, 0, 0);
    bt_tb_pkg::check(decision_of(entry) == 3'b110, "model self-check: read-only decision");

    // window 0 and one long write: S 2190, M 2700, write-only test 2190 - 68 - 34 <= 2700
    worked.window = 8'd0;
    entry = '0;
    entry = train(entry, access_event(0, 1, REUSE_LONG), worked);
    expect_entry("write-only window of one", entry, 0, 2, 0, 1, 0, 0, 0);
    bt_tb_pkg::check(decision_of(entry) == 3'b100, "model self-check: write-only decision");

    // a medium read adds E_MEM_RD and E_TAG_RD + E_MRAM_RD
    worked = default_cfg();
    entry  = '0;
    entry  = train(entry, access_event(0, 0, REUSE_MEDIUM), worked);
    expect_entry("medium read", entry, 0, 0, 0, 0, 1, 2000, 90);

    // six long reads of 3 x 65535 saturate the sums, a miss adding the region's write energy
    worked.e_sram_wr = 16'hFFFF;
    worked.e_mram_wr = 16'hFFFF;
    worked.e_tag_rd = 16'hFFFF;
    worked.e_mem_rd = 16'hFFFF;
    worked.window = 8'd100;
    entry = '0;
    for (int n = 0; n < 6; n++) entry = train(entry, access_event(0, 0, REUSE_LONG), worked);
    expect_entry("saturated sums", entry, 0, 0, 0, 0, 6, 20'hFFFFF, 20'hFFFFF);

    // two read-only windows of 200 towards MRAM: the SRAM magnitude clips at 255
    worked = default_cfg();
    worked.window = 8'd1;
    worked.inc_ro = 8'd200;
    entry = '0;
    entry = train(entry, access_event(0, 0, REUSE_SHORT), worked);
    expect_entry("first large increment", entry, 200, 0, 0, 1, 0, 0, 0);
    entry = train(entry, access_event(0, 0, REUSE_SHORT), worked);
    expect_entry("clipped weight", entry, 255, 0, 0, 1, 0, 0, 0);

    // four evictions without reuse saturate the dead counter, one with reuse steps it back
    entry = '0;
    for (int n = 0; n < 4; n++) entry = train(entry, eviction_event(0, 0), worked);
    expect_entry("dead counter saturated", entry, 0, 0, 3, 0, 0, 0, 0);
    bt_tb_pkg::check(decision_of(entry) == 3'b001, "model self-check: dead decision");
    entry = train(entry, eviction_event(0, 1), worked);
    expect_entry("dead counter after reuse", entry, 0, 0, 2, 0, 0, 0, 0);
  endfunction

  // TESTS
  task automatic test_random(input int per_bank);
    int pool[$];
    random_pool(pool, PLACE_ENTRIES);
    valid_percent = 60;
    gen_random(per_bank, pool, 15, 40);
    phase("default configuration");

    random_energy();
    random_increments(0, 8);
    cfg.window = 8'd24;
    valid_percent = 100;
    random_pool(pool, 64);
    gen_random(per_bank, pool, 10, 50);
    phase("random energies, hot entries");

    random_energy();
    random_increments(1, 40);
    cfg.window = 8'd40;
    valid_percent = 35;
    random_pool(pool, PLACE_ENTRIES);
    gen_random(per_bank / 2, pool, 20, 30);
    gen_same_entry(per_bank / 4, 8, 10, 40);
    phase("mixed traffic");
  endtask

  // Windows only grow from phase to phase, so no entry is ever past the new window.
  task automatic test_windows();
    int pool[$];
    int windows[6] = '{0, 1, 2, 3, 7, 255};
    random_pool(pool, 16);
    foreach (windows[w]) begin
      cfg.window = 8'(windows[w]);
      random_increments(0, 6);
      valid_percent = (w % 2 == 0) ? 100 : 50;
      gen_random((windows[w] == 255) ? 3000 : 600, pool, 5, 40);
      phase($sformatf("window %0d", windows[w]));
    end
  endtask

  task automatic test_saturation();
    int pool[$];
    random_pool(pool, 24);
    cfg.window = 8'd1;
    cfg.inc_ro = 8'd255;
    cfg.inc_wo = 8'd200;
    cfg.inc_rw = 8'd255;
    valid_percent = 100;
    gen_random(800, pool, 0, 50);
    phase("largest increments");

    cfg.window = 8'd64;
    cfg.e_sram_rd = 16'hFFFF;
    cfg.e_sram_wr = 16'hFFFF;
    cfg.e_mram_rd = 16'hFFFF;
    cfg.e_mram_wr = 16'hFFFF;
    cfg.e_tag_rd = 16'hFFFF;
    cfg.e_tag_wr = 16'hFFFF;
    cfg.e_mem_rd = 16'hFFFF;
    cfg.e_mem_wr = 16'hFFFF;
    random_increments(100, 255);
    gen_random(1500, pool, 0, 40);
    phase("largest energies");

    cfg.window = 8'd200;
    cfg.e_mram_wr = 16'd1;
    cfg.e_tag_wr = 16'd0;
    random_increments(200, 255);
    valid_percent = 70;
    gen_uniform(2000, pool, 1, REUSE_LONG);
    phase("saturated sums against a small one");
  endtask

  // The ratio test meets its boundary when every access of a window is a short-reuse access of
  // one type: S = n * E_SRAM_x and M = n * E_MRAM_x. With E_SRAM_x = 64 the read-only test ties
  // at E_MRAM_RD = 67 and the write-only test at E_MRAM_WR = 61.
  task automatic test_ties();
    int pool[$];
    int offsets[3] = '{-1, 0, 1};
    random_pool(pool, 32);
    cfg.e_sram_rd = 16'd64;
    cfg.e_sram_wr = 16'd64;
    foreach (offsets[k]) begin
      cfg.window = 8'(k + 1);
      cfg.e_mram_rd = 16'(67 + offsets[k]);
      cfg.e_mram_wr = 16'(61 + offsets[k]);
      random_increments(0, 2);
      valid_percent = 80;
      gen_uniform(300, pool, 0, REUSE_SHORT);
      gen_uniform(300, pool, 1, REUSE_SHORT);
      phase($sformatf("ratio boundary %0d", offsets[k]));
    end

    // read-write windows tie when the two energies of each type are equal
    cfg.window = 8'd4;
    cfg.e_mram_rd = 16'd64;
    cfg.e_mram_wr = 16'd64;
    cfg.inc_ro = 8'd1;
    cfg.inc_wo = 8'd1;
    cfg.inc_rw = 8'd1;
    gen_uniform(600, pool, 2, REUSE_SHORT);
    phase("equal sums");

    // equal increments in both directions bring the weights back to a tie
    cfg.window = 8'd5;
    random_energy();
    cfg.inc_ro = 8'd3;
    cfg.inc_wo = 8'd3;
    cfg.inc_rw = 8'd3;
    gen_random(800, pool, 5, 50);
    phase("equal increments");
  endtask

  task automatic test_dead();
    int pool[$];
    random_pool(pool, 48);
    valid_percent = 70;
    gen_dead(1500, pool);
    phase("evictions");
    valid_percent = 100;
    gen_dead(1000, pool);
    gen_same_entry(200, 16, 80, 30);
    phase("evictions back to back");
  endtask

  task automatic test_same_entry();
    int windows[4] = '{1, 2, 3, 20};
    valid_percent = 100;
    foreach (windows[w]) begin
      cfg.window = 8'(windows[w]);
      random_increments(0, 9);
      gen_same_entry(800, 1 + 7 * w, 10, 45);
      gen_same_slice(400, 3);
      phase($sformatf("one entry from four banks, window %0d", windows[w]));
    end
  endtask

  // An entry that is past a lowered window keeps counting: the 8-bit access count wraps and
  // the window ends when the count next equals WINDOW.
  task automatic test_window_lower();
    int pool[$];
    random_pool(pool, 8);
    cfg.window = 8'd60;
    valid_percent = 100;
    gen_uniform(200, pool, 2, REUSE_MEDIUM);
    phase("window 60");
    cfg.window = 8'd5;
    gen_random(1500, pool, 5, 40);
    phase("window lowered to 5");
  endtask

  // All four banks offer to one slice at once, so a slice that favoured one bank would pass
  // over the others many times in a row
  task automatic test_fair();
    valid_percent = 100;
    gen_same_slice(1500, 6);
    phase("four banks on one slice");
    bt_tb_pkg::check(
        worst_wait == NUM_BANKS - 1, $sformatf(
        "the longest wait was %0d events of other banks, %0d expected", worst_wait, NUM_BANKS - 1));
    valid_percent = 60;
    gen_same_slice(1500, 40);
    phase("four banks on one slice with gaps");
  endtask

  // A reset in the middle of traffic leaves every entry and every decision at zero
  task automatic test_reset();
    int pool[$];
    random_pool(pool, PLACE_ENTRIES);
    cfg.window = 8'd2;
    valid_percent = 80;
    gen_random(2000, pool, 10, 40);
    tick(600 + $urandom_range(400));
    apply_reset();
    phase("after a reset in traffic");
    cfg.window = 8'd3;
    gen_random(1000, pool, 10, 40);
    phase("traffic after the reset");
  endtask

  initial begin
    int seed;
    int per_bank;
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "no +TEST=<name> given");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("events=%d", per_bank)) per_bank = 3000;
    void'($value$plusargs("TRACE_INDEX=%d", trace_index));
    void'($urandom(seed));
    model = new();
    cfg = default_cfg();
    valid_percent = 50;
    event_valid = '0;
    for (int b = 0; b < NUM_BANKS; b++) event_data[b] = '0;
    $display("%s: seed %0d", test_name, seed);
    model_self_check();
    apply_reset();

    case (test_name)
      "random": test_random(per_bank);
      "windows": test_windows();
      "saturation": test_saturation();
      "ties": test_ties();
      "dead": test_dead();
      "same_entry": test_same_entry();
      "window_lower": test_window_lower();
      "reset": test_reset();
      "fair": test_fair();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    $display("%s: %0d cycles, longest wait %0d events of other banks", test_name, cycle,
             worst_wait);
    bt_tb_pkg::report(test_name);
    $finish;
  end

endmodule
