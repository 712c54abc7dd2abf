// Unit testbench of the migration engine against a bank model of a few sets.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module tb_migrate;
  import bt_pkg::*;
  import bt_migrate_pkg::*;
  import bt_tb_pkg::*;

  localparam int Sets = 16;
  localparam int SetW = $clog2(Sets);
  localparam int TagW = LINE_ADDR_W - 2 - SetW;
  localparam int KeyW = TagW + SetW;
  localparam int ActiveSets = 4;
  localparam int Buffers = MIGRATE_BUFFERS;
  localparam int PipeDepth = 4;  // step taken in P0, result in P4
  localparam int MaxRetired = 4;  // MRAM ways the model retires per set
  localparam int DrainLimit = 20_000;

  typedef logic [LINE_W-1:0] line_t;

  // CLOCK, RESET, DUT
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  bt_migrate_if #(
      .SET_W(SetW),
      .TAG_W(TagW)
  ) mig_if ();

  bt_migrate #(
      .SETS(Sets)
  ) u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .mig_if(mig_if.engine)
  );

  bt_tb_watchdog #(.MAX_CYCLES(600_000)) u_watchdog (.clk(clk));

  // KNOBS
  int unsigned ops;
  int unsigned req_percent;
  int unsigned demote_percent;
  int unsigned ready_percent;
  int unsigned retry_percent;
  int unsigned cancel_percent;
  int unsigned error_percent;
  int unsigned retire_percent;
  int unsigned long_high_percent;
  int unsigned traffic_percent;

  // BANK MODEL
  typedef struct {
    bit          valid;
    bit          retired;
    int unsigned tag;
    line_t       data;
  } way_t;

  way_t        table_q      [ActiveSets]   [ NUM_WAYS];
  bit          reserved     [ActiveSets]   [SRAM_WAYS];
  int unsigned reserve_until[ActiveSets]   [SRAM_WAYS];
  int unsigned retired_count[ActiveSets];
  int unsigned set_number   [ActiveSets];
  line_t       golden       [int unsigned];
  line_t       memory       [int unsigned];
  int unsigned next_tag;

  // MODEL OF THE ENGINE'S BUFFERS
  typedef struct {
    phase_e                 phase;
    bit                     demote;
    int unsigned            set_index;
    int unsigned            core;
    int unsigned            mram_way;
    int unsigned            sram_way;
    int unsigned            hot_tag;
    bit                     cold_valid;
    int unsigned            cold_tag;
    logic [SIG_INDEX_W-1:0] cold_sig;
    way_state_t             cold_state;
    bit                     hot_present;
    bit                     cold_present;
    bit                     error;
    int unsigned            backoff;
    int unsigned            gap_until;
    int                     release_edge;  // -1 while no release is due
  } buffer_t;

  buffer_t buffer_q[Buffers];
  buffer_t previous[Buffers];

  // steps in the model pipeline
  typedef struct {
    int unsigned due;
    int unsigned buffer;
    step_e       kind;
  } step_t;

  step_t pipe[$];

  typedef struct {
    int unsigned due;
    int unsigned buffer;
    line_t       data;
    bit          error;
  } rsp_t;

  rsp_t        rsp_queue                                         [$];

  // COUNTS
  int unsigned edge_count;
  int unsigned accepted;
  int unsigned refused;
  int unsigned releases;
  int unsigned commits;
  int unsigned migration_pulses;
  int unsigned swaps_done;
  int unsigned demotions_done;
  int unsigned give_ups;
  int unsigned backoff_ends;
  int unsigned cancels;
  int unsigned retries;
  int unsigned retirements;
  int unsigned hot_retirements;
  int unsigned forwards_checked;
  int          migration_edge;
  int          offer_buffer;  // -1 while the model sees no offer
  bit          over_before;
  int unsigned high_left;
  int unsigned low_left;
  bit          requests_on;

  function automatic buffer_t empty_buffer();
    buffer_t buffer;
    buffer.phase = PHASE_FREE;
    buffer.demote = 1'b0;
    buffer.set_index = 0;
    buffer.core = 0;
    buffer.mram_way = 0;
    buffer.sram_way = 0;
    buffer.hot_tag = 0;
    buffer.cold_valid = 1'b0;
    buffer.cold_tag = 0;
    buffer.cold_sig = '0;
    buffer.cold_state = '0;
    buffer.hot_present = 1'b0;
    buffer.cold_present = 1'b0;
    buffer.error = 1'b0;
    buffer.backoff = 0;
    buffer.gap_until = 0;
    buffer.release_edge = -1;
    return buffer;
  endfunction

  function automatic line_t random_line();
    line_t line;
    for (int w = 0; w < LINE_W / 32; w++) line[w*32+:32] = $urandom;
    return line;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic logic [KeyW-1:0] key_of(input int unsigned set_index, input int unsigned tag);
    return {TagW'(tag), SetW'(set_number[set_index])};
  endfunction

  function automatic bit set_busy(input int unsigned set_index);
    for (int b = 0; b < Buffers; b++) begin
      if (buffer_q[b].phase != PHASE_FREE && buffer_q[b].set_index == set_index) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit way_busy(input int unsigned set_index, input int unsigned way);
    for (int b = 0; b < Buffers; b++) begin
      if (buffer_q[b].phase != PHASE_FREE && !buffer_q[b].demote
          && buffer_q[b].set_index == set_index
          && (buffer_q[b].mram_way == way || buffer_q[b].sram_way == way)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int unsigned free_buffers();
    int unsigned count = 0;
    for (int b = 0; b < Buffers; b++) if (buffer_q[b].phase == PHASE_FREE) count++;
    return count;
  endfunction

  function automatic int find_set(input int unsigned set_number_value);
    for (int s = 0; s < ActiveSets; s++) if (set_number[s] == set_number_value) return s;
    return -1;
  endfunction

  // Every tag of a set must appear in at most one way.
  function automatic void check_set_unique(input int unsigned set_index);
    for (int a = 0; a < NUM_WAYS; a++) begin
      for (int b = a + 1; b < NUM_WAYS; b++) begin
        if (table_q[set_index][a].valid && table_q[set_index][b].valid) begin
          check(table_q[set_index][a].tag != table_q[set_index][b].tag, $sformatf(
                "set %0d holds line %0h in ways %0d and %0d",
                set_number[set_index],
                table_q[set_index][a].tag,
                a,
                b
                ));
        end
      end
    end
  endfunction

  function automatic void to_memory(input int unsigned tag, input line_t data);
    check(data == golden[tag], $sformatf("line %0h leaves with data that is not its latest", tag));
    memory[tag] = data;
  endfunction

  function automatic void fill_way(input int unsigned set_index, input int unsigned way);
    if (table_q[set_index][way].valid) begin
      to_memory(table_q[set_index][way].tag, table_q[set_index][way].data);
    end
    table_q[set_index][way].valid = 1'b1;
    table_q[set_index][way].tag = next_tag;
    table_q[set_index][way].data = random_line();
    golden[next_tag] = table_q[set_index][way].data;
    next_tag++;
  endfunction

  // RESET AND SETUP
  initial begin
    if (!$value$plusargs("ops=%d", ops)) ops = 400;
    if (!$value$plusargs("req_percent=%d", req_percent)) req_percent = 20;
    if (!$value$plusargs("demote_percent=%d", demote_percent)) demote_percent = 40;
    if (!$value$plusargs("ready_percent=%d", ready_percent)) ready_percent = 60;
    if (!$value$plusargs("retry_percent=%d", retry_percent)) retry_percent = 8;
    if (!$value$plusargs("cancel_percent=%d", cancel_percent)) cancel_percent = 5;
    if (!$value$plusargs("error_percent=%d", error_percent)) error_percent = 3;
    if (!$value$plusargs("retire_percent=%d", retire_percent)) retire_percent = 0;
    if (!$value$plusargs("long_high_percent=%d", long_high_percent)) long_high_percent = 0;
    if (!$value$plusargs("traffic_percent=%d", traffic_percent)) traffic_percent = 30;

    next_tag = 32'h100 + $urandom_range(1023, 0);
    for (int s = 0; s < ActiveSets; s++) begin
      int unsigned candidate;
      do candidate = $urandom_range(Sets - 1, 0); while (find_set(candidate) >= 0);
      set_number[s] = candidate;
      retired_count[s] = 0;
      for (int w = 0; w < NUM_WAYS; w++) begin
        table_q[s][w].valid   = 1'b0;
        table_q[s][w].retired = 1'b0;
        if ($urandom_range(3, 0) != 0) fill_way(s, w);
      end
      for (int w = 0; w < SRAM_WAYS; w++) reserved[s][w] = 1'b0;
    end
    for (int b = 0; b < Buffers; b++) begin
      buffer_q[b] = empty_buffer();
      buffer_q[b].release_edge = -1;
    end
    edge_count = 0;
    accepted = 0;
    refused = 0;
    releases = 0;
    commits = 0;
    migration_pulses = 0;
    swaps_done = 0;
    demotions_done = 0;
    give_ups = 0;
    backoff_ends = 0;
    cancels = 0;
    retries = 0;
    retirements = 0;
    hot_retirements = 0;
    forwards_checked = 0;
    migration_edge = -1;
    offer_buffer = -1;
    over_before = 1'b0;
    high_left = 0;
    low_left = 100;
    requests_on = 1'b0;

    mig_if.req_valid = 1'b0;
    mig_if.req_demote = 1'b0;
    mig_if.req_set = '0;
    mig_if.req_core = '0;
    mig_if.req_mram_way = '0;
    mig_if.req_sram_way = '0;
    mig_if.req_hot_tag = '0;
    mig_if.req_cold_valid = 1'b0;
    mig_if.req_cold_tag = '0;
    mig_if.req_cold_sig = '0;
    mig_if.req_cold_state = '0;
    mig_if.req_cold_data = '0;
    mig_if.step_ready = 1'b0;
    mig_if.done_valid = 1'b0;
    mig_if.done_buffer = '0;
    mig_if.done_result = '0;
    mig_if.done_data = '0;
    mig_if.done_error = 1'b0;
    mig_if.rsp_valid = 1'b0;
    mig_if.rsp_buffer = '0;
    mig_if.rsp_data = '0;
    mig_if.rsp_error = 1'b0;
    mig_if.lookup_key = '0;
    mig_if.busy_set = '0;
    mig_if.over_threshold = 1'b0;

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    requests_on = 1'b1;
    wait (accepted >= ops);
    requests_on = 1'b0;
    repeat (DrainLimit) begin
      @(posedge clk);
      if (free_buffers() == Buffers && pipe.size() == 0 && rsp_queue.size() == 0) break;
    end
    repeat (4) @(posedge clk);
    final_checks();
    report("tb_migrate");
    $finish;
  end

  // END OF TEST
  task automatic final_checks();
    int unsigned in_table;
    check(free_buffers() == Buffers, "buffers still busy at the end of the drain");
    check(mig_if.idle, "engine not idle after the drain");
    check(releases == accepted, $sformatf("%0d requests taken, %0d released", accepted, releases));
    check(migration_pulses == commits, $sformatf(
          "%0d commits, %0d migration events", commits, migration_pulses));
    check(commits == swaps_done + demotions_done, "commit count");
    foreach (golden[tag]) begin
      in_table = 0;
      for (int s = 0; s < ActiveSets; s++) begin
        for (int w = 0; w < NUM_WAYS; w++) begin
          if (table_q[s][w].valid && table_q[s][w].tag == tag) begin
            in_table++;
            check(table_q[s][w].data == golden[tag], $sformatf(
                  "line %0h in way %0d has stale data", tag, w));
          end
        end
      end
      check(in_table <= 1, $sformatf("line %0h is in %0d ways", tag, in_table));
      if (in_table == 0) begin
        check(memory.exists(tag) && memory[tag] == golden[tag], $sformatf("line %0h is lost", tag));
      end
    end
    $display("tb_migrate: %0d requests taken, %0d refused, %0d swaps, %0d demotions,", accepted,
             refused, swaps_done, demotions_done);
    $display("tb_migrate: %0d give-ups, %0d backoff ends, %0d cancels, %0d retries,", give_ups,
             backoff_ends, cancels, retries);
    $display("tb_migrate: %0d retirements, %0d of them of a way in a swap, %0d forwarded reads",
             retirements, hot_retirements, forwards_checked);
  endtask

  // PER EDGE
  always @(posedge clk) begin
    if (rst_n) begin
      edge_count++;
      observe();
      advance();
      execute();
      respond();
      traffic();
      drive();
    end
  end

  // OUTPUTS AGAINST THE MODEL, BEFORE THIS EDGE
  task automatic observe();
    int unsigned expected_ways;
    int unsigned expected_named;
    logic [Buffers-1:0] expected_line;
    logic [Buffers-1:0] expected_set;
    bit expected_data_valid;
    line_t expected_data;
    int set_index;

    // releases and migration events
    for (int b = 0; b < Buffers; b++) begin
      if (mig_if.released[b]) begin
        check(
            buffer_q[b].release_edge == int'(edge_count), $sformatf(
            "buffer %0d released at edge %0d, expected %0d", b, edge_count, buffer_q[b].release_edge
            ));
        releases++;
        buffer_q[b].phase = PHASE_FREE;
        buffer_q[b].release_edge = -1;
      end else begin
        check(buffer_q[b].release_edge == -1 || buffer_q[b].release_edge > int'(edge_count),
              $sformatf("buffer %0d not released at edge %0d", b, buffer_q[b].release_edge));
      end
    end
    if (mig_if.migration) migration_pulses++;
    check(mig_if.migration == (migration_edge == int'(edge_count)), $sformatf(
          "migration event %0b at edge %0d", mig_if.migration, edge_count));

    // request answer
    if (mig_if.req_valid) begin
      set_index = find_set(mig_if.req_set);
      check(mig_if.req_ready == (free_buffers() != 0 && !set_busy(set_index
            ) && (mig_if.req_demote || !mig_if.over_threshold)), $sformatf(
            "req_ready %0b for set %0d", mig_if.req_ready, mig_if.req_set));
    end
    check(mig_if.free_count == free_buffers(), "free_count");
    check(mig_if.idle == (free_buffers() == Buffers), "idle");

    // lookups
    expected_data_valid = 1'b0;
    expected_data = '0;
    for (int b = 0; b < Buffers; b++) begin
      bit busy;
      bit hot_match;
      bit cold_match;
      busy = buffer_q[b].phase != PHASE_FREE;
      hot_match = busy && !buffer_q[b].demote &&
          key_of(buffer_q[b].set_index, buffer_q[b].hot_tag) == mig_if.lookup_key;
      cold_match = busy && buffer_q[b].cold_valid &&
          key_of(buffer_q[b].set_index, buffer_q[b].cold_tag) == mig_if.lookup_key;
      expected_line[b] = hot_match || cold_match;
      expected_set[b] = busy && SetW'(set_number[buffer_q[b].set_index])
          == mig_if.lookup_key[SetW-1:0];
      if (hot_match && buffer_q[b].hot_present && !buffer_q[b].error) begin
        expected_data_valid = 1'b1;
        expected_data = golden[buffer_q[b].hot_tag];
      end
      if (cold_match && buffer_q[b].cold_present && !buffer_q[b].error) begin
        expected_data_valid = 1'b1;
        expected_data = golden[buffer_q[b].cold_tag];
      end
      check(mig_if.buffer_valid[b] == busy, $sformatf("buffer_valid[%0d]", b));
    end
    check(mig_if.lookup_line == expected_line, "lookup_line");
    check(mig_if.lookup_set == expected_set, "lookup_set");
    check(mig_if.lookup_data_valid == expected_data_valid, "lookup_data_valid");
    if (expected_data_valid) begin
      forwards_checked++;
      check(mig_if.lookup_data == expected_data, $sformatf(
            "lookup_data for key %0h is not the line's latest data", mig_if.lookup_key));
    end

    // busy ways and named SRAM ways
    expected_ways = 0;
    expected_named = 0;
    set_index = find_set(mig_if.busy_set);
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (set_index >= 0 && way_busy(set_index, w)) expected_ways |= 1 << w;
    end
    for (int b = 0; b < Buffers; b++) begin
      if (buffer_q[b].phase != PHASE_FREE && !buffer_q[b].demote) begin
        expected_named |= 1 << buffer_q[b].sram_way;
      end
    end
    check(mig_if.busy_ways == NUM_WAYS'(expected_ways), "busy_ways");
    check(mig_if.sram_named == SRAM_WAYS'(expected_named), "sram_named");

    // step offer
    if (offer_buffer >= 0) begin
      check(mig_if.step_valid && int'(mig_if.step_buffer) == offer_buffer,
            "step withdrawn before it was taken");
    end
    if (mig_if.step_valid) check_offer();
  endtask

  task automatic check_offer();
    int unsigned b;
    step_e kind;
    step_e expected_kind;
    b = mig_if.step_buffer;
    kind = step_e'(mig_if.step_kind);
    case (buffer_q[b].phase)
      PHASE_READ: expected_kind = STEP_READ;
      PHASE_COMMIT: expected_kind = buffer_q[b].demote ? STEP_DEMOTE : STEP_SWAP;
      PHASE_GIVE_UP: expected_kind = STEP_GIVE_UP;
      default: begin
        check(1'b0, $sformatf("step offered for buffer %0d in phase %s", b, buffer_q[b].phase.name()
              ));
        return;
      end
    endcase
    check(kind == expected_kind, $sformatf(
          "step %s offered, expected %s", kind.name(), expected_kind.name()));
    if (offer_buffer < 0) begin
      // a new offer was picked at the previous edge
      check(edge_count >= buffer_q[b].gap_until, "step offered again before the retry gap");
      if (kind == STEP_SWAP || kind == STEP_DEMOTE) begin
        check(!over_before, "commit offered while the write queue was at the threshold");
      end
      offer_buffer = b;
    end
    check(mig_if.step_set == SetW'(set_number[buffer_q[b].set_index]), "step_set");
    check(mig_if.step_core == CORE_W'(buffer_q[b].core), "step_core");
    if (!buffer_q[b].demote) begin
      check(mig_if.step_mram_way == WAY_W'(buffer_q[b].mram_way), "step_mram_way");
      check(mig_if.step_sram_way == WAY_W'(buffer_q[b].sram_way), "step_sram_way");
      check(mig_if.step_hot_tag == TagW'(buffer_q[b].hot_tag), "step_hot_tag");
      check(mig_if.step_cold_valid == buffer_q[b].cold_valid, "step_cold_valid");
    end
    if (buffer_q[b].cold_valid) begin
      check(mig_if.step_cold_tag == TagW'(buffer_q[b].cold_tag), "step_cold_tag");
    end
    if (buffer_q[b].demote) begin
      check(mig_if.step_cold_sig == buffer_q[b].cold_sig, "step_cold_sig");
      check(mig_if.step_cold_state == buffer_q[b].cold_state, "step_cold_state");
      check(mig_if.step_data == golden[buffer_q[b].cold_tag], "demotion step data");
    end
    if (kind == STEP_SWAP) begin
      check(mig_if.step_data == golden[buffer_q[b].hot_tag], "swap step data");
    end
  endtask

  // EVENTS TAKEN AT THIS EDGE
  // Conditions use the state before the edge and results go into buffer_q.
  task automatic advance();
    previous = buffer_q;

    for (int b = 0; b < Buffers; b++) begin
      // MRAM line arrived and read result known
      if (previous[b].phase == PHASE_DATA && previous[b].hot_present) begin
        if (previous[b].error) begin
          buffer_q[b].release_edge = edge_count + 1;
          cancels++;
        end else begin
          buffer_q[b].phase   = PHASE_COMMIT;
          buffer_q[b].backoff = 0;
        end
      end
      // backoff above the threshold
      if (previous[b].phase == PHASE_COMMIT && mig_if.over_threshold
          && !(mig_if.step_valid && mig_if.step_buffer == b)) begin
        if (previous[b].backoff == BACKOFF_LIMIT - 1) begin
          backoff_ends++;
          if (previous[b].demote) begin
            buffer_q[b].phase = PHASE_GIVE_UP;
          end else begin
            buffer_q[b].release_edge = edge_count + 1;
          end
        end else begin
          buffer_q[b].backoff = previous[b].backoff + 1;
        end
      end
    end

    // request taken
    if (mig_if.req_valid && mig_if.req_ready) take_request();
    else if (mig_if.req_valid) refused++;

    // step taken
    if (mig_if.step_valid && mig_if.step_ready) begin
      int unsigned b;
      b = mig_if.step_buffer;
      case (previous[b].phase)
        PHASE_READ: buffer_q[b].phase = PHASE_READ_SENT;
        PHASE_COMMIT: buffer_q[b].phase = PHASE_COMMIT_SENT;
        default: buffer_q[b].phase = PHASE_GIVE_UP_SENT;
      endcase
      pipe.push_back('{due: edge_count + PipeDepth, buffer: b, kind: step_e'(mig_if.step_kind)});
      offer_buffer = -1;
    end

    // result delivered
    if (mig_if.done_valid) take_result();

    // MRAM line delivered
    if (mig_if.rsp_valid) begin
      int unsigned b;
      b = mig_if.rsp_buffer;
      buffer_q[b].hot_present = 1'b1;
      if (mig_if.rsp_error) buffer_q[b].error = 1'b1;
    end

    over_before = mig_if.over_threshold;
  endtask

  task automatic take_request();
    int unsigned b;
    int set_index;
    b = 0;
    while (previous[b].phase != PHASE_FREE) b++;
    set_index = find_set(mig_if.req_set);
    accepted++;
    buffer_q[b] = empty_buffer();
    buffer_q[b].phase = mig_if.req_demote ? PHASE_COMMIT : PHASE_READ;
    buffer_q[b].demote = mig_if.req_demote;
    buffer_q[b].set_index = set_index;
    buffer_q[b].core = mig_if.req_core;
    buffer_q[b].mram_way = mig_if.req_mram_way;
    buffer_q[b].sram_way = mig_if.req_sram_way;
    buffer_q[b].hot_tag = mig_if.req_hot_tag;
    buffer_q[b].cold_valid = mig_if.req_demote || mig_if.req_cold_valid;
    buffer_q[b].cold_tag = mig_if.req_cold_tag;
    buffer_q[b].cold_sig = mig_if.req_cold_sig;
    buffer_q[b].cold_state = mig_if.req_cold_state;
    buffer_q[b].cold_present = mig_if.req_demote;
    buffer_q[b].release_edge = -1;
    // the demoted line leaves its way, which waits for its fill
    if (mig_if.req_demote) begin
      int unsigned way;
      way = mig_if.req_sram_way;
      table_q[set_index][way].valid = 1'b0;
      reserved[set_index][way] = 1'b1;
      reserve_until[set_index][way] = edge_count + $urandom_range(80, 10);
    end
  endtask

  task automatic take_result();
    int unsigned b;
    result_e result;
    b = mig_if.done_buffer;
    result = result_e'(mig_if.done_result);
    if (result == RESULT_RETRY) begin
      retries++;
      buffer_q[b].gap_until = edge_count + RETRY_GAP;
    end
    case (previous[b].phase)
      PHASE_READ_SENT: begin
        if (result == RESULT_DONE) begin
          buffer_q[b].phase = PHASE_DATA;
          buffer_q[b].cold_present = previous[b].cold_valid;
          if (previous[b].cold_valid && mig_if.done_error) buffer_q[b].error = 1'b1;
        end else if (result == RESULT_RETRY) begin
          buffer_q[b].phase = PHASE_READ;
        end else begin
          buffer_q[b].release_edge = edge_count + 1;
          cancels++;
        end
      end
      PHASE_COMMIT_SENT: begin
        if (result == RESULT_DONE) begin
          buffer_q[b].release_edge = edge_count + 1;
          migration_edge = edge_count + 1;
          commits++;
        end else if (result == RESULT_RETRY) begin
          buffer_q[b].phase = PHASE_COMMIT;
        end else if (previous[b].demote) begin
          buffer_q[b].phase = PHASE_GIVE_UP;
          cancels++;
        end else begin
          buffer_q[b].release_edge = edge_count + 1;
          cancels++;
        end
      end
      PHASE_GIVE_UP_SENT: begin
        if (result == RESULT_DONE) buffer_q[b].release_edge = edge_count + 1;
        else buffer_q[b].phase = PHASE_GIVE_UP;
      end
      default:
      check(1'b0, $sformatf("result for buffer %0d in phase %s", b, previous[b].phase.name()));
    endcase
  endtask

  // P4 OF THE MODEL PIPELINE
  task automatic execute();
    mig_if.done_valid <= 1'b0;
    if (pipe.size() != 0 && pipe[0].due == edge_count) begin
      step_t step;
      result_e result;
      line_t data;
      bit error;
      step  = pipe.pop_front();
      data  = '0;
      error = 1'b0;
      case (step.kind)
        STEP_READ: result = execute_read(step.buffer, data, error);
        STEP_SWAP: result = execute_swap(step.buffer);
        STEP_DEMOTE: result = execute_demote(step.buffer);
        default: result = execute_give_up(step.buffer);
      endcase
      mig_if.done_valid  <= 1'b1;
      mig_if.done_buffer <= step.buffer[0];
      mig_if.done_result <= result;
      mig_if.done_data   <= data;
      mig_if.done_error  <= error;
    end
  endtask

  // Both ways must still hold the lines the request named.
  function automatic bit swap_lines_in_place(input int unsigned b);
    int unsigned s;
    way_t hot;
    way_t cold;
    s = buffer_q[b].set_index;
    hot = table_q[s][buffer_q[b].mram_way];
    cold = table_q[s][buffer_q[b].sram_way];
    if (!hot.valid || hot.retired || hot.tag != buffer_q[b].hot_tag) return 1'b0;
    if (buffer_q[b].cold_valid) return cold.valid && cold.tag == buffer_q[b].cold_tag;
    return !cold.valid;
  endfunction

  function automatic result_e execute_read(input int unsigned b, output line_t data,
                                           output bit error);
    int unsigned s;
    s = buffer_q[b].set_index;
    data = random_line();
    error = 1'b0;
    if (chance(retry_percent)) return RESULT_RETRY;
    if (!swap_lines_in_place(b)) return RESULT_CANCEL;
    if (buffer_q[b].cold_valid) begin
      data  = table_q[s][buffer_q[b].sram_way].data;
      error = chance(error_percent);
    end
    rsp_queue.push_back('{due: edge_count + $urandom_range(30, 8), buffer: b,
                        data: table_q[s][buffer_q[b].mram_way].data, error: chance(error_percent)
                        });
    return RESULT_DONE;
  endfunction

  function automatic result_e execute_swap(input int unsigned b);
    int unsigned s;
    int unsigned mram_way;
    int unsigned sram_way;
    line_t cold_data;
    s = buffer_q[b].set_index;
    mram_way = buffer_q[b].mram_way;
    sram_way = buffer_q[b].sram_way;
    cold_data = mig_if.cold_data[b];
    if (chance(retry_percent)) return RESULT_RETRY;
    if (!swap_lines_in_place(b)) return RESULT_CANCEL;
    table_q[s][sram_way].valid = 1'b1;
    table_q[s][sram_way].tag   = buffer_q[b].hot_tag;
    table_q[s][sram_way].data  = hot_data_of(b);
    if (buffer_q[b].cold_valid) begin
      check(cold_data == golden[buffer_q[b].cold_tag], "swap commit: partner data in P4");
      table_q[s][mram_way].tag  = buffer_q[b].cold_tag;
      table_q[s][mram_way].data = cold_data;
    end else begin
      table_q[s][mram_way].valid = 1'b0;
    end
    check(sram_way < SRAM_WAYS && mram_way >= SRAM_WAYS, "swap ways in the wrong regions");
    check_set_unique(s);
    swaps_done++;
    return RESULT_DONE;
  endfunction

  function automatic result_e execute_demote(input int unsigned b);
    int unsigned s;
    int way;
    int valid_way;
    s = buffer_q[b].set_index;
    if (chance(retry_percent)) return RESULT_RETRY;
    if (chance(cancel_percent)) return RESULT_CANCEL;
    way = -1;
    valid_way = -1;
    for (int w = SRAM_WAYS; w < NUM_WAYS; w++) begin
      if (!table_q[s][w].retired && !table_q[s][w].valid && way < 0) way = w;
      if (!table_q[s][w].retired && table_q[s][w].valid) valid_way = w;
    end
    if (way < 0 && valid_way < 0) return RESULT_CANCEL;
    if (way < 0) begin
      way = valid_way;
      to_memory(table_q[s][way].tag, table_q[s][way].data);
    end
    table_q[s][way].valid = 1'b1;
    table_q[s][way].tag   = buffer_q[b].cold_tag;
    table_q[s][way].data  = demoted_data_of(b);
    check_set_unique(s);
    demotions_done++;
    return RESULT_DONE;
  endfunction

  function automatic result_e execute_give_up(input int unsigned b);
    if (chance(retry_percent)) return RESULT_RETRY;
    to_memory(buffer_q[b].cold_tag, demoted_data_of(b));
    give_ups++;
    return RESULT_DONE;
  endfunction

  // The step data left P0 with the pass, so P4 uses what was offered when the step was taken.
  line_t step_data_taken[Buffers];

  always @(posedge clk) begin
    if (mig_if.step_valid && mig_if.step_ready)
      step_data_taken[mig_if.step_buffer] <= mig_if.step_data;
  end

  function automatic line_t hot_data_of(input int unsigned b);
    check(step_data_taken[b] == golden[buffer_q[b].hot_tag], "swap commit: hot line data");
    return step_data_taken[b];
  endfunction

  function automatic line_t demoted_data_of(input int unsigned b);
    check(step_data_taken[b] == golden[buffer_q[b].cold_tag], "demoted line data");
    return step_data_taken[b];
  endfunction

  // MRAM RESPONSES, one per cycle
  task automatic respond();
    mig_if.rsp_valid <= 1'b0;
    if (rsp_queue.size() != 0 && rsp_queue[0].due <= edge_count) begin
      rsp_t rsp;
      rsp = rsp_queue.pop_front();
      mig_if.rsp_valid  <= 1'b1;
      mig_if.rsp_buffer <= rsp.buffer[0];
      mig_if.rsp_data   <= rsp.data;
      mig_if.rsp_error  <= rsp.error;
    end
  endtask

  // OTHER PASSES OF THE BANK
  // They touch only ways and lines that no migration holds.
  task automatic traffic();
    int unsigned s;
    int unsigned w;
    for (int set_index = 0; set_index < ActiveSets; set_index++) begin
      for (int way = 0; way < SRAM_WAYS; way++) begin
        if (reserved[set_index][way] && edge_count >= reserve_until[set_index][way]) begin
          reserved[set_index][way] = 1'b0;
          fill_way(set_index, way);
        end
      end
    end
    if (!chance(traffic_percent)) return;
    s = $urandom_range(ActiveSets - 1, 0);
    w = $urandom_range(NUM_WAYS - 1, 0);
    if (way_busy(s, w) || table_q[s][w].retired) return;
    if (table_q[s][w].valid && line_busy(table_q[s][w].tag)) return;
    if (w < SRAM_WAYS && reserved[s][w]) return;
    if (step_in_pipe(s)) return;
    if (retire_percent != 0 && w >= SRAM_WAYS && chance(retire_percent) && chance(25)) begin
      retire_way(s, w);
    end else if (table_q[s][w].valid && chance(50)) begin
      table_q[s][w].data = random_line();
      golden[table_q[s][w].tag] = table_q[s][w].data;
    end else begin
      fill_way(s, w);
    end
  endtask

  // A line stays a hazard until its buffer is released, even after its commit has placed it.
  function automatic bit line_busy(input int unsigned tag);
    for (int b = 0; b < Buffers; b++) begin
      if (buffer_q[b].phase != PHASE_FREE && buffer_q[b].cold_valid
          && buffer_q[b].cold_tag == tag) begin
        return 1'b1;
      end
      if (buffer_q[b].phase != PHASE_FREE && !buffer_q[b].demote
          && buffer_q[b].hot_tag == tag) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit step_in_pipe(input int unsigned set_index);
    foreach (pipe[i]) if (buffer_q[pipe[i].buffer].set_index == set_index) return 1'b1;
    return 1'b0;
  endfunction

  // A retirement writes the line out and takes the way out of use.
  function automatic void retire_way(input int unsigned s, input int unsigned w);
    if (retired_count[s] >= MaxRetired) return;
    if (table_q[s][w].valid) to_memory(table_q[s][w].tag, table_q[s][w].data);
    table_q[s][w].valid   = 1'b0;
    table_q[s][w].retired = 1'b1;
    retired_count[s]++;
    retirements++;
  endfunction

  // Review case R3: the hot line's way fails verify and retires while its swap is in flight.
  task automatic retire_hot_way();
    for (int b = 0; b < Buffers; b++) begin
      if (buffer_q[b].phase != PHASE_FREE && !buffer_q[b].demote
          && buffer_q[b].phase != PHASE_COMMIT_SENT && buffer_q[b].phase != PHASE_READ_SENT
          && !step_in_pipe(
              buffer_q[b].set_index
          )) begin
        if (retired_count[buffer_q[b].set_index] < MaxRetired) hot_retirements++;
        retire_way(buffer_q[b].set_index, buffer_q[b].mram_way);
        return;
      end
    end
  endtask

  // NEXT INPUTS
  task automatic drive();
    mig_if.req_valid  <= 1'b0;
    mig_if.step_ready <= chance(ready_percent);
    if (retire_percent != 0 && chance(retire_percent)) retire_hot_way();

    // write-queue threshold
    if (high_left != 0) begin
      high_left--;
      if (high_left == 0) low_left = $urandom_range(300, 30);
    end else if (low_left != 0) begin
      low_left--;
      if (low_left == 0) begin
        high_left = chance(long_high_percent) ? $urandom_range(900, 600) : $urandom_range(150, 10);
      end
    end
    mig_if.over_threshold <= requests_on && high_left != 0;

    // lookups, mostly at lines in flight
    mig_if.lookup_key <= lookup_target();
    mig_if.busy_set <= SetW'(set_number[$urandom_range(ActiveSets-1, 0)]);

    if (requests_on && accepted < ops && chance(req_percent)) begin
      if (chance(demote_percent)) drive_demotion();
      else drive_swap();
    end
  endtask

  function automatic logic [KeyW-1:0] lookup_target();
    int unsigned b;
    b = $urandom_range(Buffers - 1, 0);
    if (buffer_q[b].phase != PHASE_FREE && chance(80)) begin
      if (!buffer_q[b].demote && chance(50)) begin
        return key_of(buffer_q[b].set_index, buffer_q[b].hot_tag);
      end
      return key_of(buffer_q[b].set_index, buffer_q[b].cold_tag);
    end
    return key_of($urandom_range(ActiveSets - 1, 0), $urandom);
  endfunction

  task automatic drive_swap();
    int unsigned s;
    int m;
    int unsigned sram_way;
    int tries;
    s = $urandom_range(ActiveSets - 1, 0);
    m = -1;
    for (tries = 0; tries < 8 && m < 0; tries++) begin
      int unsigned w;
      w = $urandom_range(NUM_WAYS - 1, SRAM_WAYS);
      if (table_q[s][w].valid && !table_q[s][w].retired && !way_busy(s, w)) m = w;
    end
    if (m < 0) return;
    sram_way = $urandom_range(SRAM_WAYS - 1, 0);
    if (way_busy(s, sram_way) || reserved[s][sram_way] || step_in_pipe(s)) return;
    mig_if.req_valid <= 1'b1;
    mig_if.req_demote <= 1'b0;
    mig_if.req_set <= SetW'(set_number[s]);
    mig_if.req_core <= CORE_W'($urandom);
    mig_if.req_mram_way <= WAY_W'(m);
    mig_if.req_sram_way <= WAY_W'(sram_way);
    mig_if.req_hot_tag <= TagW'(table_q[s][m].tag);
    mig_if.req_cold_valid <= table_q[s][sram_way].valid;
    mig_if.req_cold_tag <= TagW'(table_q[s][sram_way].valid ? table_q[s][sram_way].tag : $urandom);
    mig_if.req_cold_sig <= SIG_INDEX_W'($urandom);
    mig_if.req_cold_state <= way_state_t'($urandom);
    mig_if.req_cold_data <= random_line();
  endtask

  // A demotion is only asked for when the engine will take it, as P3 decides it.
  task automatic drive_demotion();
    int unsigned s;
    int unsigned way;
    way_state_t  state;
    s   = $urandom_range(ActiveSets - 1, 0);
    way = $urandom_range(SRAM_WAYS - 1, 0);
    if (free_buffers() == 0 || set_busy(s) || step_in_pipe(s)) return;
    if (!table_q[s][way].valid || reserved[s][way]) return;
    state = way_state_t'($urandom);
    state.state = (state.state == MESI_M) ? MESI_E : state.state;
    state.reused = 1'b1;
    state.retired = 1'b0;
    mig_if.req_valid <= 1'b1;
    mig_if.req_demote <= 1'b1;
    mig_if.req_set <= SetW'(set_number[s]);
    mig_if.req_core <= CORE_W'($urandom);
    mig_if.req_mram_way <= WAY_W'($urandom);
    mig_if.req_sram_way <= WAY_W'(way);
    mig_if.req_hot_tag <= TagW'($urandom);
    mig_if.req_cold_valid <= 1'b1;
    mig_if.req_cold_tag <= TagW'(table_q[s][way].tag);
    mig_if.req_cold_sig <= SIG_INDEX_W'($urandom);
    mig_if.req_cold_state <= state;
    mig_if.req_cold_data <= table_q[s][way].data;
  endtask

endmodule
