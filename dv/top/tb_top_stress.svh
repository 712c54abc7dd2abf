// STRESS REGISTERS
localparam logic [11:0] STRESS_WQ_THRESHOLD_ADDR = 12'h010;
localparam logic [11:0] STRESS_MIGRATE_THRESHOLD_ADDR = 12'h01C;
localparam logic [11:0] STRESS_GATE_IDLE_ADDR = 12'h020;
localparam logic [31:0] STRESS_CTRL_LEARNED = 32'h1;
localparam logic [31:0] STRESS_CTRL_PREFETCH = 32'h2;
localparam logic [31:0] STRESS_CTRL_SCRUB = 32'h4;
localparam logic [31:0] STRESS_CTRL_GATING = 32'h8;
localparam int STRESS_PCS = 6;  // pool PCs per core
localparam int STRESS_STREAMS = 2;  // stride streams per core
localparam int STRESS_STREAM_LINES = 256;  // four pages per stream, then it wraps
localparam int STRESS_WINDOW_SETS = 16;  // sets of a bank that the streams and pool share

// PORT COUNTS
// Requests, snoops and AXI transfers seen at the ports since the last reset. The event counters
// start from zero at the same reset.
longint stress_requests[16];  // by opcode, at the last beat
longint stress_legal_atomics;
longint stress_snoops;
longint stress_reads;
longint stress_writes;
longint stress_cu_data;  // CleanUnique answered with Data, the copy was lost on the way
longint stress_cu_ack;
logic [3:0] stress_opcode_of[NUM_CORES][64];  // by request ID

always @(posedge clk) begin
  if (!rst_n) begin
    foreach (stress_requests[i]) stress_requests[i] = 0;
    stress_legal_atomics = 0;
    stress_snoops = 0;
    stress_reads = 0;
    stress_writes = 0;
    stress_cu_data = 0;
    stress_cu_ack = 0;
  end else begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (core_req_valid[c] && core_req_ready[c] && core_req_last[c]) begin
        stress_requests[core_req_opcode[c]]++;
        if (core_req_opcode[c] == REQ_ATOMIC && amo_legal(
                core_req_amo_op[c], core_req_amo_size64[c], int'(core_req_addr[c][OFFSET_W-1:0])
            )) begin
          stress_legal_atomics++;
        end
        stress_opcode_of[c][core_req_id[c]] = core_req_opcode[c];
      end
      if (core_rsp_valid[c] && core_rsp_ready[c] && core_rsp_last[c] &&
          stress_opcode_of[c][core_rsp_id[c]] == REQ_CLEAN_UNIQUE) begin
        if (core_rsp_opcode[c] == RSP_DATA) stress_cu_data++;
        else stress_cu_ack++;
      end
      if (core_snp_valid[c] && core_snp_ready[c]) stress_snoops++;
    end
    if (m_axi_arvalid && m_axi_arready) stress_reads++;
    if (m_axi_awvalid && m_axi_awready) stress_writes++;
  end
end

// TRAFFIC
// Pool lines take every request kind. Stream lines are only ever loaded, so they stay clean,
// and the sets that hold no pool line (cold sets) can take invalidate by set/way under traffic
// without losing data the reference model expects.
line_t stress_pool[$];
int stress_hot_count;
bit stress_pool_set[int];  // bank * SETS_PER_BANK + set
int stress_cold_sets[NUM_BANKS][$];
int stress_window_cold[NUM_BANKS][$];  // cold sets inside the window
int stress_stream_share;
logic [PC_W-1:0] stress_pcs[NUM_CORES][STRESS_PCS];
logic [PC_W-1:0] stress_stream_pc[NUM_CORES][STRESS_STREAMS];
longint stress_stream_base[NUM_CORES][STRESS_STREAMS];
int stress_stream_next[NUM_CORES][STRESS_STREAMS];  // position in the stream
int stress_stream_stride[NUM_CORES][STRESS_STREAMS];

// THE WINDOW
// Back-invalidations come from snoop-filter sets that run out of ways. At 16 sets the traffic's
// 16 sets per bank share four filter sets, so at larger set counts the window takes the 16 sets
// that share four filter sets too: 0 to 3, then the same four a filter-set count further on.
// At 16 sets the window is sets 0 to 15 in order.
localparam int STRESS_WINDOW_ROWS = STRESS_WINDOW_SETS / SF_SETS_DIVISOR;

function automatic int stress_window_set(input int k);
  /*verilator no_inline_task*/
  return k % STRESS_WINDOW_ROWS + (k / STRESS_WINDOW_ROWS) * (SETS_PER_BANK / SF_SETS_DIVISOR);
endfunction

function automatic void stress_add_set(input int bank, input int set, input int lines,
                                       input longint tag_base);
  /*verilator no_inline_task*/
  stress_pool_set[bank*SETS_PER_BANK+set] = 1;
  for (int i = 0; i < lines; i++) stress_pool.push_back(make_line(bank, set, tag_base + i));
endfunction

// Streams own prefetcher streams 0 and 1 of their core, and pool PCs map to streams 2 and 3, so
// pool loads never take over a stride stream.
function automatic void stress_build(input int sets[$], input int lines_per_set,
                                     input int stream_share);
  /*verilator no_inline_task*/
  stress_pool.delete();
  stress_pool_set.delete();
  for (int b = 0; b < NUM_BANKS; b++) begin
    foreach (sets[i]) stress_add_set(b, sets[i], lines_per_set, 64'h100 + 64'h40 * i);
  end

  // the first eight lines after the shuffle are the hot ones
  stress_pool.shuffle();
  stress_hot_count = 8;
  for (int b = 0; b < NUM_BANKS; b++) begin
    stress_cold_sets[b].delete();
    stress_window_cold[b].delete();
    for (int s = 0; s < SETS_PER_BANK; s++) begin
      if (!stress_pool_set.exists(b * SETS_PER_BANK + s)) stress_cold_sets[b].push_back(s);
    end
    for (int k = 0; k < STRESS_WINDOW_SETS; k++) begin
      if (!stress_pool_set.exists(b * SETS_PER_BANK + stress_window_set(k))) begin
        stress_window_cold[b].push_back(stress_window_set(k));
      end
    end
  end

  stress_stream_share = stream_share;
  for (int c = 0; c < NUM_CORES; c++) begin
    for (int k = 0; k < STRESS_PCS; k++) stress_pcs[c][k] = pc_for_stream(2 + k % 2, c);
    for (int s = 0; s < STRESS_STREAMS; s++) begin
      stress_stream_pc[c][s] = pc_for_stream(s, c);
      stress_stream_base[c][s] = (64'h4_0000 + 64'(16 * c + 4 * s)) * NUM_BANKS * SETS_PER_BANK;
      stress_stream_next[c][s] = $urandom_range(7);
      stress_stream_stride[c][s] = 1 + $urandom_range(2);
    end
  end
endfunction

// A stream walks 16 lines at a time, which fill the window's first four sets in every bank,
// and then jumps to the next four. The jump is a whole line count of the filter sets, so it
// stays in the window at every set count and leaves the page at 64 sets and more. At 16 sets
// the stream is contiguous.
function automatic line_t stress_stream_line(input int core, input int s, input int position);
  /*verilator no_inline_task*/
  int chunk_lines, wrapped;
  chunk_lines = NUM_BANKS * STRESS_WINDOW_ROWS;
  wrapped = position % STRESS_STREAM_LINES;
  return line_t'(stress_stream_base[core][s] +
                 longint'(wrapped / chunk_lines) * NUM_BANKS * (SETS_PER_BANK / SF_SETS_DIVISOR) +
                 longint'(wrapped % chunk_lines));
endfunction

function automatic cmd_t stress_stream_cmd(input int core);
  /*verilator no_inline_task*/
  cmd_t cmd;
  int   s;
  s = $urandom_range(STRESS_STREAMS - 1);
  cmd = new_cmd(CMD_LOAD, stress_stream_line(core, s, stress_stream_next[core][s]));
  cmd.pc = stress_stream_pc[core][s];
  stress_stream_next[core][s] += stress_stream_stride[core][s];
  if (stress_stream_next[core][s] >= STRESS_STREAM_LINES) begin
    stress_stream_next[core][s] = $urandom_range(7);
  end
  return cmd;
endfunction

// One atomic in twenty is refused: a reserved operation or a misaligned address.
function automatic cmd_t stress_atomic(input line_t line);
  /*verilator no_inline_task*/
  cmd_t cmd;
  int   offset;
  cmd = new_cmd(CMD_ATOMIC, line);
  cmd.size64 = $urandom_range(1);
  cmd.amo_op = 4'($urandom_range(AMO_CAS));
  cmd.swap = {$urandom, $urandom};
  offset = cmd.size64 ? 8 * $urandom_range(7) : 4 * $urandom_range(15);
  if ($urandom_range(19) == 0) begin
    if ($urandom_range(1)) cmd.amo_op = 4'($urandom_range(AMO_CAS + 1, 15));
    else if (cmd.size64) offset = 8 * $urandom_range(6) + $urandom_range(1, 7);
    else offset = 4 * $urandom_range(14) + $urandom_range(1, 3);
  end else if (cmd.amo_op == AMO_CAS && $urandom_range(1)) begin
    cmd.data = amo_extract(current(line), offset, cmd.size64);
  end
  cmd.addr[OFFSET_W-1:0] = 6'(offset);
  return cmd;
endfunction

function automatic cmd_t stress_cmd(input int core);
  /*verilator no_inline_task*/
  cmd_t cmd;
  line_t line;
  int pick;
  if ($urandom_range(99) < stress_stream_share) return stress_stream_cmd(core);
  line = ($urandom_range(3) == 0) ? stress_pool[$urandom_range(stress_hot_count-1)] :
      stress_pool[$urandom_range(stress_pool.size()-1)];
  pick = $urandom_range(99);
  if (pick < 32) cmd = new_cmd(CMD_LOAD, line);
  else if (pick < 60) cmd = new_cmd(CMD_STORE, line);
  else if (pick < 72) cmd = new_cmd(CMD_EVICT, line);
  else if (pick < 86) cmd = stress_atomic(line);
  else if (pick < 92) cmd = new_cmd(CMD_CLEAN_SHARED, line);
  else if (pick < 98) cmd = new_cmd(CMD_CLEAN_INVALID, line);
  else begin
    cmd = new_cmd(CMD_RAW, line);
    cmd.opcode = 4'($urandom_range(8, 15));
  end
  cmd.pc = stress_pcs[core][$urandom_range(STRESS_PCS-1)];
  return cmd;
endfunction

// A long run that is stopped from outside keeps its last progress line, so each one is flushed.
localparam int STRESS_PROGRESS_OPS = 2000;

int stress_issued;
int stress_total;

task automatic stress_traffic(input int ops_per_core);
  /*verilator no_inline_task*/
  int remaining[NUM_CORES];
  bit busy;
  foreach (remaining[c]) remaining[c] = ops_per_core;
  do begin
    busy = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (remaining[c] > 0) begin
        busy = 1;
        if (cmd_q[c].size() < 4) begin
          void'(push_cmd(c, stress_cmd(c)));
          remaining[c]--;
          stress_issued++;
          if (stress_issued % STRESS_PROGRESS_OPS == 0) begin
            $display("%s: %0d of %0d operations issued at cycle %0d", test_name, stress_issued,
                     stress_total, cycle);
            $fflush();
          end
        end
      end
    end
    tick();
  end while (busy);
  wait_idle();
endtask

// SNOOP DELAYS
// A held core takes no snoop, so its answer comes late while its own requests keep flowing.
bit stress_hold_on = 0;

task automatic stress_snoop_holder();
  /*verilator no_inline_task*/
  int left[NUM_CORES];
  foreach (left[c]) left[c] = 0;
  while (stress_hold_on) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (left[c] > 0) begin
        left[c]--;
        if (left[c] == 0) snoop_hold[c] = 0;
      end else if ($urandom_range(299) == 0) begin
        snoop_hold[c] = 1;
        left[c] = $urandom_range(1, 40);
      end
    end
    tick();
  end
  foreach (snoop_hold[c]) snoop_hold[c] = 0;
endtask

// MRAM ERRORS
// One flipped bit per MRAM row at a time, and at most two flips in any row over the whole test,
// so every injected error stays correctable whether or not the row was rewritten in between.
bit stress_inject_on = 0;
int stress_flips[longint];
int stress_injected = 0;

task automatic stress_flip_set(input int bank, input int set);
  /*verilator no_inline_task*/
  int macro;
  macro = bank * 8 + set % MRAM_SUBARRAYS;
  for (int way = 0; way < MRAM_WAYS; way++) begin
    logic [MRAM_ROW_W-1:0] mask;
    int row;
    longint key;
    row = (set / MRAM_SUBARRAYS) * MRAM_WAYS + way;
    key = longint'(macro) * 65536 + longint'(row);
    if (!stress_flips.exists(key)) stress_flips[key] = 0;
    if (stress_flips[key] >= 2) continue;
    mask = '0;
    mask[$urandom_range(MRAM_ROW_W-1)] = 1'b1;
    bt_mram_inject_pkg::flip_stored(macro, row, mask);
    stress_flips[key]++;
    stress_injected++;
    tick();
  end
endtask

function automatic int stress_set_flips(input int bank, input int set);
  /*verilator no_inline_task*/
  int most;
  most = 0;
  for (int way = 0; way < MRAM_WAYS; way++) begin
    longint key;
    key = longint'(bank * 8 + set % MRAM_SUBARRAYS) * 65536 +
        longint'((set / MRAM_SUBARRAYS) * MRAM_WAYS + way);
    if (stress_flips.exists(key) && stress_flips[key] > most) most = stress_flips[key];
  end
  return most;
endfunction

// Above 16 sets three flips in four go to the window, where the traffic keeps its lines.
task automatic stress_injector(input int gap);
  /*verilator no_inline_task*/
  while (stress_inject_on) begin
    tick($urandom_range(gap / 2, gap));
    if (stress_inject_on) begin
      int bank, set;
      bank = $urandom_range(NUM_BANKS - 1);
      if (SETS_PER_BANK > STRESS_WINDOW_SETS && $urandom_range(3) != 0) begin
        set = stress_window_set($urandom_range(STRESS_WINDOW_SETS - 1));
      end else begin
        set = $urandom_range(SETS_PER_BANK - 1);
      end
      stress_flip_set(bank, set);
    end
  end
endtask

// APB AGENT
// The only APB master while traffic runs: maintenance operations, counter and status reads,
// and way-pair requests when enabled. MAINT_CMD is written only while start reads zero.
bit stress_agent_on = 0;
bit stress_pairs_on = 0;
bit stress_maint_pending = 0;
int stress_maint_started[8];
int stress_maint_flushes = 0;
bit stress_flush_running = 0;
longint stress_flush_quiet_from;  // traffic start or the end of the last flush all
int stress_maint_busy_reads = 0;
int stress_counter_reads = 0;
int stress_pair_writes = 0;
logic [63:0] stress_last_counter[EVENT_COUNTERS];

task automatic stress_maint_close();
  /*verilator no_inline_task*/
  logic [31:0] status;
  bit error;
  apb_read(INT_STATUS_ADDR, status, error);
  soft_check(status[INT_MAINT_DONE], $sformatf(
             "INT_STATUS %h after MAINT_CMD.start read zero, maint_done not set", status));
  apb_write(INT_STATUS_ADDR, 32'h1 << INT_MAINT_DONE, error);
  stress_maint_pending = 0;
  if (stress_flush_running) stress_flush_quiet_from = cycle;
  stress_flush_running = 0;
endtask

// FLUSH-ALL SPACING
// A flush all keeps MAINT_CMD busy for one pass per set and way of a bank, about 82,000 cycles
// at 1,024 sets. One is picked only after the traffic has run 16 cycles per set and way since
// the start or since the last one ended. A run that has none by nine tenths of its operations
// gets one then, so every run has a flush all under traffic and the large runs have it late.
int stress_run_flush_base;

function automatic int stress_run_flushes();
  /*verilator no_inline_task*/
  return stress_maint_flushes - stress_run_flush_base;
endfunction

function automatic bit stress_flush_due();
  /*verilator no_inline_task*/
  return stress_run_flushes() == 0 && stress_issued * 10 >= stress_total * 9;
endfunction

function automatic bit stress_flush_spaced();
  /*verilator no_inline_task*/
  return cycle - stress_flush_quiet_from >=
      longint'(SETS_PER_BANK) * NUM_WAYS * FLUSH_STEP_CYCLES;
endfunction

task automatic stress_maint_step();
  /*verilator no_inline_task*/
  logic [31:0] command, lo, hi;
  logic [ADDR_W-1:0] addr;
  bit error, aimed;
  int pick, op, bank, set;
  apb_read(MAINT_CMD_ADDR, command, error);
  if (command[31]) begin
    stress_maint_busy_reads++;
    return;
  end
  if (stress_maint_pending) stress_maint_close();

  pick  = $urandom_range(99);
  bank  = $urandom_range(NUM_BANKS - 1);
  aimed = $urandom_range(3) != 0;
  set   = $urandom_range(1023);  // set bits above the bank's set count are ignored
  if (aimed) begin
    set = (set & ~(SETS_PER_BANK - 1)) | stress_window_set($urandom_range(STRESS_WINDOW_SETS - 1));
  end
  lo = 32'(set) | (32'($urandom_range(NUM_WAYS - 1)) << 16);
  hi = 32'(bank) << 8;
  if (pick < 3 && !stress_flush_spaced()) pick = $urandom_range(3, 99);
  if (stress_flush_due()) pick = 0;
  if (pick < 3) op = 8;
  else if (pick < 28) op = MAINT_CLEAN_SET_WAY;
  else if (pick < 50) op = MAINT_CLEAN_INV_SET_WAY;
  else if (pick < 70) op = MAINT_CLEAN_ADDR;
  else if (pick < 88) op = MAINT_CLEAN_INV_ADDR;
  else if (pick < 97) op = MAINT_INVALIDATE_SET_WAY;
  else op = $urandom_range(5, 7);

  if (op == MAINT_CLEAN_ADDR || op == MAINT_CLEAN_INV_ADDR) begin
    if ($urandom_range(3) == 0) begin
      int core, stream, position;
      core = $urandom_range(NUM_CORES - 1);
      stream = $urandom_range(STRESS_STREAMS - 1);
      position = stress_stream_next[core][stream] + STRESS_STREAM_LINES - 2;
      addr = addr_of(stress_stream_line(core, stream, position));
    end else begin
      addr = addr_of(stress_pool[$urandom_range(stress_pool.size()-1)]);
    end
    lo = addr[31:0];
    hi = 32'(addr[ADDR_W-1:32]);
  end
  if (op == MAINT_INVALIDATE_SET_WAY) begin
    int cold;
    if (aimed && stress_window_cold[bank].size() > 0) begin
      cold = stress_window_cold[bank][$urandom_range(stress_window_cold[bank].size()-1)];
    end else begin
      if (stress_cold_sets[bank].size() == 0) return;
      cold = stress_cold_sets[bank][$urandom_range(stress_cold_sets[bank].size()-1)];
    end
    set = (set & ~(SETS_PER_BANK - 1)) | cold;
    lo = 32'(set) | (lo & 32'h000F_0000);
  end

  apb_write(MAINT_ADDR_LO_ADDR, lo, error);
  apb_write(MAINT_ADDR_HI_ADDR, hi, error);
  if (op == 8) begin
    apb_write(MAINT_CMD_ADDR, 32'h8000_0008 | 32'($urandom_range(7)), error);
    stress_maint_flushes++;
    stress_flush_running = 1;
  end else begin
    apb_write(MAINT_CMD_ADDR, 32'h8000_0000 | 32'(op), error);
    stress_maint_started[op]++;
  end
  stress_maint_pending = 1;
endtask

// Waits for the running operation, which may be a flush all, and checks its maint_done.
task automatic stress_maint_settle();
  /*verilator no_inline_task*/
  logic [31:0] command;
  bit error;
  longint started, limit;
  started = cycle;
  limit   = (flush_timeout() > 100_000) ? flush_timeout() : 100_000;
  do apb_read(MAINT_CMD_ADDR, command, error); while (command[31] && cycle - started < limit);
  soft_check(!command[31], $sformatf(
             "maintenance operation still running %0d cycles after traffic", limit));
  if (stress_maint_pending) stress_maint_close();
endtask

// A consistent 64-bit read never goes back, also across a wrap of the low word.
task automatic stress_counter_step();
  /*verilator no_inline_task*/
  logic [63:0] reading;
  longint at;
  int n;
  n = $urandom_range(EVENT_COUNTERS - 1);
  read_counter(n, reading, at);
  soft_check(reading >= stress_last_counter[n], $sformatf(
             "counter %0d read as %h at cycle %0d, below the earlier reading %h",
             n,
             reading,
             at,
             stress_last_counter[n]
             ));
  stress_last_counter[n] = reading;
  stress_counter_reads++;
endtask

task automatic stress_status_step();
  /*verilator no_inline_task*/
  logic [31:0] status, interrupts, info;
  bit error;
  apb_read(STATUS_ADDR, status, error);
  soft_check(!error && status[0] && status[1] == l2_restored, $sformatf(
             "STATUS %h with l2_ready 1 and l2_restored %0d", status, l2_restored));
  apb_read(INT_STATUS_ADDR, interrupts, error);
  soft_check((interrupts & 32'h5E) == 0, $sformatf(
             "INT_STATUS %h: an uncorrectable, fatal, write, restore or overflow error", interrupts
             ));
  apb_read(ERR_INFO_ADDR, info, error);
  soft_check(!info[0] || (info[2:1] == 2'd0 && info[5:3] == 3'd3), $sformatf(
             "ERR_INFO %h: only corrected MRAM data errors were injected", info));
endtask

task automatic stress_pair_step();
  /*verilator no_inline_task*/
  logic [31:0] pairs;
  bit error;
  pairs = 0;
  for (int p = 0; p < NUM_BANKS * SRAM_PAIRS; p++) if ($urandom_range(3) == 0) pairs[p] = 1'b1;
  apb_write(PAIR_GATE_ADDR, pairs, error);
  stress_pair_writes++;
endtask

// One mask in eight is empty in both regions, so that core's fills are bypassed for a while.
int stress_mask_writes = 0;

task automatic stress_mask_step();
  /*verilator no_inline_task*/
  logic [SRAM_WAYS-1:0] sram;
  logic [MRAM_WAYS-1:0] mram;
  sram = SRAM_WAYS'($urandom);
  mram = MRAM_WAYS'($urandom);
  if ($urandom_range(7) == 0) begin
    sram = '0;
    mram = '0;
  end
  set_way_mask($urandom_range(NUM_CORES - 1), sram, mram);
  stress_mask_writes++;
endtask

task automatic stress_default_masks();
  /*verilator no_inline_task*/
  for (int c = 0; c < NUM_CORES; c++) set_way_mask(c, '1, '1);
endtask

task automatic stress_agent();
  /*verilator no_inline_task*/
  while (stress_agent_on) begin
    int pick;
    pick = $urandom_range(99);
    if (pick < 45) stress_maint_step();
    else if (pick < 70) stress_counter_step();
    else if (pick < 82) stress_status_step();
    else if (pick < 90) stress_mask_step();
    else if (stress_pairs_on) stress_pair_step();
    tick($urandom_range(5, 60));
  end
  stress_maint_settle();
  stress_default_masks();
endtask

// POWER-DOWN DENIALS
// With lines held in the L1s the snoop filter lists them, so a request must be denied.
bit stress_deny_on = 0;
int stress_denies = 0;

task automatic stress_deny_probes();
  /*verilator no_inline_task*/
  while (stress_deny_on) begin
    int held;
    pwr_outcome_e outcome;
    int cycles;
    tick($urandom_range(800, 3000));
    held = 0;
    for (int c = 0; c < NUM_CORES; c++) held += l1_state[c].num();
    if (!stress_deny_on || held < 8) continue;
    u_pwr.request(1000, outcome, cycles);
    soft_check(outcome == PWR_DENY, $sformatf(
               "power-down with %0d lines held in the L1s answered %s after %0d cycles",
               held,
               outcome.name(),
               cycles
               ));
    u_pwr.release_request();
    tick(2);
    stress_denies++;
  end
endtask

// RUN
// Below these rates per 1,000 operations a run has spent its traffic with MAINT_CMD busy or
// without the set pressure that evicts lines held in the L1s.
localparam int STRESS_MIN_MAINT = 5;
localparam int STRESS_MIN_BACKINV = 50;

int stress_inject_gap;
int stress_scrub_interval;
logic [31:0] stress_ctrl;

function automatic int stress_maint_count();
  /*verilator no_inline_task*/
  int total;
  total = stress_maint_flushes;
  for (int op = 0; op <= MAINT_INVALIDATE_SET_WAY; op++) total += stress_maint_started[op];
  return total;
endfunction

task automatic stress_run(input int ops, input bit deny_probes);
  /*verilator no_inline_task*/
  logic [63:0] backinv_before, backinv_after;
  longint unused, started, backinv;
  int maint_before, maint;
  read_counter(8, backinv_before, unused);
  maint_before = stress_maint_count();
  stress_run_flush_base = stress_maint_flushes;
  stress_issued = 0;
  stress_total = NUM_CORES * ops;
  started = cycle;
  stress_flush_quiet_from = cycle;
  stress_agent_on  = 1;
  stress_inject_on = 1;
  stress_hold_on   = 1;
  stress_deny_on   = deny_probes;
  fork
    begin
      stress_traffic(ops);
      stress_agent_on  = 0;
      stress_inject_on = 0;
      stress_hold_on   = 0;
      stress_deny_on   = 0;
    end
    stress_agent();
    stress_injector(stress_inject_gap);
    stress_snoop_holder();
    stress_deny_probes();
  join
  $display(
      "%s: traffic done at cycle %0d: maintenance %0d %0d %0d %0d %0d and %0d flush all, %0d busy reads, %0d counter reads, %0d mask writes, %0d pair writes, %0d flips, %0d denials",
      test_name, cycle, stress_maint_started[0], stress_maint_started[1], stress_maint_started[2],
      stress_maint_started[3], stress_maint_started[4], stress_maint_flushes,
      stress_maint_busy_reads, stress_counter_reads, stress_mask_writes, stress_pair_writes,
      stress_injected, stress_denies);

  // maintenance and back-invalidation rates
  read_counter(8, backinv_after, unused);
  maint   = stress_maint_count() - maint_before;
  backinv = longint'(backinv_after - backinv_before);
  $display(
      "%s: %0d operations in %0d cycles: %0d maintenance operations (%0d flush all) and %0d back-invalidations, at least %0d and %0d needed",
      test_name, stress_total, cycle - started, maint, stress_run_flushes(), backinv,
      STRESS_MIN_MAINT * stress_total / 1000, STRESS_MIN_BACKINV * stress_total / 1000);
  $fflush();
  soft_check(stress_run_flushes() > 0, "no flush all was started under traffic");
  soft_check(longint'(maint) * 1000 >= longint'(STRESS_MIN_MAINT) * stress_total, $sformatf(
             "%0d maintenance operations under %0d operations, fewer than %0d per 1,000",
             maint,
             stress_total,
             STRESS_MIN_MAINT
             ));
  soft_check(backinv * 1000 >= longint'(STRESS_MIN_BACKINV) * stress_total, $sformatf(
             "%0d back-invalidations under %0d operations, fewer than %0d per 1,000",
             backinv,
             stress_total,
             STRESS_MIN_BACKINV
             ));
endtask

// Counters 14 and 15 start just below a low-word wrap, so the reads under traffic cross it.
task automatic stress_configure();
  /*verilator no_inline_task*/
  bit error;
  apb_write(STRESS_WQ_THRESHOLD_ADDR, 32'($urandom_range(2, 12)), error);
  apb_write(STRESS_MIGRATE_THRESHOLD_ADDR, 32'h0, error);
  apb_write(SCRUB_INTERVAL_ADDR, 32'(stress_scrub_interval), error);
  apb_write(STRESS_GATE_IDLE_ADDR, 32'd4, error);
  apb_write(INT_STATUS_ADDR, 32'h7F, error);
  apb_write(INT_ENABLE_ADDR, 32'h7F, error);
  foreach (stress_last_counter[n]) stress_last_counter[n] = '0;
  write_counter(14, 64'h0000_0002_FFFF_0000);
  write_counter(15, 64'h0000_0005_FFE0_0000);
  stress_last_counter[14] = 64'h0000_0002_FFFF_0000;
  stress_last_counter[15] = 64'h0000_0005_FFE0_0000;
  apb_write(CTRL_ADDR, stress_ctrl, error);
endtask

int stress_ops;

function automatic void stress_knobs();
  /*verilator no_inline_task*/
  if (!$value$plusargs("OPS=%d", stress_ops)) stress_ops = 1500;
  if (!$value$plusargs("SCRUB_INTERVAL=%d", stress_scrub_interval)) stress_scrub_interval = 24;
  if (!$value$plusargs("INJECT_GAP=%d", stress_inject_gap)) stress_inject_gap = 2000;
  stress_ctrl = STRESS_CTRL_LEARNED | STRESS_CTRL_PREFETCH | STRESS_CTRL_SCRUB;
  if (!$test$plusargs("NO_GATING")) stress_ctrl |= STRESS_CTRL_GATING;
  stress_pairs_on = $test$plusargs("PAIRS");
  foreach (stress_maint_started[i]) stress_maint_started[i] = 0;
endfunction

// COUNTER RULES
// Checked at a quiet point against what the ports saw since the last reset. Our reading of the
// counter table:
// * every demand request counts at most once in counters 0 to 4;
// * a demand miss reads memory, so counter 4 is at most the AXI reads, and every AXI read is a
//   demand miss, a prefetch sent to a bank or the refetch of an uncorrectable clean line;
// * counter 5 is every WriteBack accepted, counter 6 every AXI write and counter 7 every snoop
//   a core accepted, back-invalidations and maintenance included.
task automatic stress_counter_rules(input string when, input longint asked);
  /*verilator no_inline_task*/
  logic [63:0] count[EVENT_COUNTERS];
  logic [31:0] sent, dropped;
  longint demand, hits_and_misses;
  longint unused;
  for (int n = 0; n < EVENT_COUNTERS; n++) read_counter(n, count[n], unused);
  read_perf(2, sent);
  read_perf(3, dropped);
  demand = stress_requests[REQ_READ_SHARED] + stress_requests[REQ_READ_UNIQUE] +
      stress_requests[REQ_CLEAN_UNIQUE] + stress_requests[REQ_WRITE_BACK] + stress_legal_atomics;
  hits_and_misses = longint'(count[0] + count[1] + count[2] + count[3] + count[4]);
  $display(
      "%s: %s: requests RS %0d RU %0d CU %0d WB %0d Evict %0d atomics %0d (%0d legal) CS %0d CI %0d, %0d snoops, %0d AXI reads, %0d AXI writes",
      test_name, when, stress_requests[REQ_READ_SHARED], stress_requests[REQ_READ_UNIQUE],
      stress_requests[REQ_CLEAN_UNIQUE], stress_requests[REQ_WRITE_BACK],
      stress_requests[REQ_EVICT], stress_requests[REQ_ATOMIC], stress_legal_atomics,
      stress_requests[REQ_CLEAN_SHARED], stress_requests[REQ_CLEAN_INVALID], stress_snoops,
      stress_reads, stress_writes);
  $display(
      "%s: %s: counters %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d, PERF[2] %0d PERF[3] %0d",
      test_name, when, count[0], count[1], count[2], count[3], count[4], count[5], count[6],
      count[7], count[8], count[9], count[10], count[11], count[12], count[13], sent, dropped);
  soft_check(
      hits_and_misses <= demand, $sformatf(
      "%s: counters 0 to 4 sum to %0d, above the %0d demand requests", when, hits_and_misses, demand
      ));
  soft_check(longint'(count[4]) <= stress_reads, $sformatf(
             "%s: %0d demand misses, but only %0d AXI reads", when, count[4], stress_reads));
  soft_check(stress_reads <= longint'(count[4] + count[13]) + longint'(sent), $sformatf(
             "%s: %0d AXI reads, more than %0d demand misses, %0d prefetches and %0d refetches",
             when,
             stress_reads,
             count[4],
             sent,
             count[13]
             ));
  soft_check(longint'(count[5]) == stress_requests[REQ_WRITE_BACK], $sformatf(
             "%s: counter 5 is %0d, %0d WriteBacks were accepted",
             when,
             count[5],
             stress_requests[REQ_WRITE_BACK]
             ));
  soft_check(longint'(count[6]) == stress_writes, $sformatf(
             "%s: counter 6 is %0d, %0d AXI writes were issued", when, count[6], stress_writes));
  soft_check(longint'(count[7]) == stress_snoops, $sformatf(
             "%s: counter 7 is %0d, the cores accepted %0d snoops", when, count[7], stress_snoops));
  soft_check(count[8] <= count[7], $sformatf(
             "%s: %0d back-invalidations but %0d snoops", when, count[8], count[7]));
  soft_check(count[13] == 0, $sformatf(
             "%s: %0d uncorrectable errors, only single flips were injected", when, count[13]));
  soft_check(longint'(sent) + longint'(dropped) == asked, $sformatf(
             "%s: PERF[2] + PERF[3] is %0d + %0d, the prefetcher model asked for %0d",
             when,
             sent,
             dropped,
             asked
             ));
endtask

// END OF A STRESS TEST
// A fresh line read into MRAM in static mode gets one flip in every MRAM row of its set, and the
// patrol scrub must find it. Clock gating and learned placement are cleared for the wait.
task automatic stress_scrub_probe();
  /*verilator no_inline_task*/
  logic [63:0] earlier, later;
  logic [31:0] interrupts;
  longint unused;
  line_t x;
  result_t r;
  bit error;
  int bank, set;
  bank = $urandom_range(NUM_BANKS - 1);
  set  = -1;
  for (int k = 0; k < NUM_BANKS && set < 0; k++) begin
    int b;
    b = (bank + k) % NUM_BANKS;
    for (int i = 0; i < stress_cold_sets[b].size() && set < 0; i++) begin
      if (stress_set_flips(b, stress_cold_sets[b][i]) == 0) begin
        set  = stress_cold_sets[b][i];
        bank = b;
      end
    end
  end
  soft_check(set >= 0, "every cold set has flips already, the scrub probe has no clean set");
  if (set < 0) set = stress_cold_sets[bank][0];
  x = make_line(bank, set, 64'h6000 + 64'($urandom_range(255)));

  // drain the MRAM write queues first, or the threshold can send the fill to SRAM
  apb_write(CTRL_ADDR, stress_ctrl & STRESS_CTRL_PREFETCH, error);
  wait_quiet();
  load(0, x, r);
  evict(0, x, r);
  wait_quiet();
  apb_write(INT_STATUS_ADDR, 32'h1, error);
  read_counter(12, earlier, unused);
  stress_flip_set(bank, set);
  apb_write(CTRL_ADDR, stress_ctrl & ~(STRESS_CTRL_GATING | STRESS_CTRL_LEARNED), error);
  tick(4 * SETS_PER_BANK * NUM_WAYS * (stress_scrub_interval + 8) + 2000);
  read_counter(12, later, unused);
  apb_read(INT_STATUS_ADDR, interrupts, error);
  soft_check(later > earlier, $sformatf(
             "patrol scrub found none of the flips in the set of line %h (counter 12 %0d)", x, later
             ));
  soft_check(interrupts[INT_ECC_CORRECTED] && (interrupts & 32'h5E) == 0, $sformatf(
             "INT_STATUS %h after the scrub probe, expected ecc_corrected only", interrupts));
  apb_write(CTRL_ADDR, stress_ctrl, error);
endtask

task automatic stress_finish(input longint asked);
  /*verilator no_inline_task*/
  int stale, checked;
  bit done, error;
  stress_scrub_probe();

  flush_cores();
  apb_write(CTRL_ADDR, stress_ctrl & (STRESS_CTRL_LEARNED | STRESS_CTRL_PREFETCH), error);
  wait_quiet();
  maint_run(MAINT_CLEAN_INV_SET_WAY, 1, 0, 0, "flush all after the stress", done);
  wait_quiet();
  stale   = 0;
  checked = 0;
  foreach (touched[line]) begin
    if (poisoned.exists(line) || write_error_line.exists(line)) continue;
    checked++;
    if (memory_value(line) != current(line)) begin
      stale++;
      if (stale <= 4) $display("%s: line %h stale in memory after flush all", test_name, line);
    end
  end
  $display("%s: %0d touched lines checked in memory after flush all", test_name, checked);
  soft_check(stale == 0, $sformatf(
             "flush all: %0d of %0d lines hold an older value in memory", stale, checked));
  stress_counter_rules("end", asked);
  compare_counters("end of the stress");
  if (stress_ctrl & STRESS_CTRL_LEARNED) check_pred_data(64);
  end_check();
endtask

// 1. EVERY FEATURE AT ONCE
task automatic test_stress_all();
  /*verilator no_inline_task*/
  longint asked_before;
  int sets[$];
  stress_knobs();
  sets = {stress_window_set(0), stress_window_set(3), stress_window_set(6), stress_window_set(9)};
  stress_build(sets, 10, 20);
  stress_configure();
  asked_before = prefetch_asked;
  stress_run(stress_ops, 0);
  if (stress_pairs_on) begin
    bit error;
    stress_pairs_on = 0;
    apb_write(PAIR_GATE_ADDR, 32'h0, error);
    wait_pwr_idle();
  end
  stress_finish(prefetch_asked - asked_before);
endtask

// 2. POWER-DOWN AND RESTORE BETWEEN STRESS ROUNDS
// Each round ends with the cores flushed, a dirty MRAM line in a pool set of every bank (static
// placement, scrub off) and the counter rules, then the power-down runs with scrub, learned
// placement, prefetch and clock gating on again. After the restore every touched line is read
// back through the cores, so lost or stale MRAM and SRAM data shows in the L1 models.
task automatic test_stress_power();
  /*verilator no_inline_task*/
  longint asked_before;
  int sets[$];
  int rounds;
  bit error;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 3;
  stress_knobs();
  sets = {stress_window_set(0), stress_window_set(3), stress_window_set(6), stress_window_set(9)};
  stress_build(sets, 10, 20);
  stress_pairs_on = 1;
  stress_configure();
  asked_before = prefetch_asked;
  for (int round = 0; round < rounds; round++) begin
    line_t lines[$];
    int unsigned newer;
    int cycles;
    string what;
    what = $sformatf("round %0d", round);
    stress_run(stress_ops, 1);

    flush_cores();
    wait_pwr_idle();
    apb_write(CTRL_ADDR, STRESS_CTRL_PREFETCH, error);
    // A threshold of 3 keeps the one write of each new line from asking for a swap, so the
    // lines stay in MRAM over the power-down.
    apb_write(STRESS_MIGRATE_THRESHOLD_ADDR, 32'h3, error);
    for (int b = 0; b < NUM_BANKS; b++) begin
      make_dirty_mram(b, make_line(b, sets[round%sets.size()], 64'h7000 + 64'(16 * round + b)));
    end
    wait_quiet();
    apb_write(STRESS_MIGRATE_THRESHOLD_ADDR, 32'h0, error);
    stress_counter_rules({what, ", before the power-down"}, prefetch_asked - asked_before);
    apb_write(CTRL_ADDR, stress_ctrl, error);

    power_down_accept(what, cycles);
    newer = lines_newer_than_memory();
    $display("%s: %s: %0d lines newer than memory at accept", test_name, what, newer);
    soft_check(
        newer >= NUM_BANKS, $sformatf(
        "%s: %0d lines newer than memory at accept, the dirty MRAM lines are missing", what, newer
        ));
    power_cycle(1);
    wait_ready();
    expect_restored(1, {what, ": wake"});
    expect_restore_error(0, {what, ": wake"});
    stress_configure();
    asked_before = prefetch_asked;
    foreach (touched[line]) lines.push_back(line);
    read_lines(lines);
    $display("%s: %s: %0d lines read back after the restore", test_name, what, lines.size());
  end
  stress_pairs_on = 0;
  apb_write(PAIR_GATE_ADDR, 32'h0, error);
  wait_pwr_idle();
  stress_finish(prefetch_asked - asked_before);
endtask

// 3. TWO HOT SETS PER BANK
// Both sets of a bank share one snoop-filter set, so 48 lines per bank compete for 16 ways
// and eight filter entries.
task automatic test_stress_hotset();
  /*verilator no_inline_task*/
  longint asked_before;
  int sets[$];
  stress_knobs();
  sets = {1, 1 + SETS_PER_BANK / 4};
  stress_build(sets, 24, 8);
  stress_configure();
  asked_before = prefetch_asked;
  stress_run(stress_ops, 0);
  stress_finish(prefetch_asked - asked_before);
endtask

// 4. UPGRADE RACES ON ONE LINE WHILE IT LEAVES THE L2
// Every core issues a request for the line in the same cycle, from a prepared holder state.
// One core then fills the line's set with other lines, and a clean-invalidate by address or a
// clean-invalidate sweep of the set runs over APB at the same time.
task automatic stress_race_maint(input line_t x, input int variant);
  /*verilator no_inline_task*/
  bit done;
  tick($urandom_range(12));
  case (variant)
    0: maint_addr(MAINT_CLEAN_INV_ADDR, x, "race: clean-invalidate by address", done);
    1: maint_set(MAINT_CLEAN_INV_SET_WAY, x, "race: clean-invalidate sweep", done);
    2: maint_addr(MAINT_CLEAN_ADDR, x, "race: clean by address", done);
    default: ;
  endcase
endtask

function automatic cmd_t stress_race_cmd(input line_t x);
  /*verilator no_inline_task*/
  int pick;
  pick = $urandom_range(9);
  if (pick < 5) return new_cmd(CMD_STORE, x);
  if (pick < 6) return new_cmd(CMD_LOAD, x);
  if (pick < 7) return new_cmd(CMD_EVICT, x);
  if (pick < 8) return new_cmd(CMD_CLEAN_INVALID, x);
  return stress_atomic(x);
endfunction

task automatic stress_race_setup(input line_t x, input int kind, input int first);
  /*verilator no_inline_task*/
  result_t r;
  case (kind)
    0: for (int c = 0; c < NUM_CORES; c++) load(c, x, r);
    1: begin
      store(first, x, r);
      load((first + 1) % NUM_CORES, x, r);
    end
    2: store(first, x, r);
    3: begin
      store(first, x, r);
      evict(first, x, r);
    end
    default: begin
      load(first, x, r);
      load((first + 2) % NUM_CORES, x, r);
    end
  endcase
endtask

task automatic test_stress_race();
  /*verilator no_inline_task*/
  longint asked_before;
  int sets[$];
  int rounds;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 40;
  stress_knobs();
  sets = {2, 2 + SETS_PER_BANK / 4};
  stress_build(sets, 20, 0);
  stress_configure();
  asked_before = prefetch_asked;
  stress_inject_on = 1;
  stress_hold_on = 1;
  fork
    stress_injector(stress_inject_gap);
    stress_snoop_holder();
  join_none

  for (int round = 0; round < rounds; round++) begin
    line_t x;
    line_t fillers[$];
    int filler_core;
    x = stress_pool[$urandom_range(stress_pool.size()-1)];
    foreach (stress_pool[i]) begin
      if (stress_pool[i] != x && bank_of_line(
              stress_pool[i]
          ) == bank_of_line(
              x
          ) && set_of_line(
              stress_pool[i]
          ) == set_of_line(
              x
          )) begin
        fillers.push_back(stress_pool[i]);
      end
    end
    fillers.shuffle();
    stress_race_setup(x, $urandom_range(4), $urandom_range(NUM_CORES - 1));

    // the race: one request per core in the same cycle, then the fills behind one of them
    filler_core = $urandom_range(NUM_CORES - 1);
    for (int c = 0; c < NUM_CORES; c++) void'(push_cmd(c, stress_race_cmd(x)));
    for (int i = 0; i < 12 && i < fillers.size(); i++) begin
      void'(push_cmd(filler_core, new_cmd(CMD_LOAD, fillers[i])));
    end
    fork
      stress_race_maint(x, $urandom_range(3));
      wait_idle();
    join
    wait_idle();
  end
  stress_inject_on = 0;
  stress_hold_on   = 0;
  tick(stress_inject_gap + 100);
  $display("%s: %0d CleanUnique answered with Data, %0d with Ack, %0d flips", test_name,
           stress_cu_data, stress_cu_ack, stress_injected);
  soft_check(stress_cu_data > 0 && stress_cu_ack > 0, $sformatf(
             "CleanUnique answered %0d times with Data and %0d with Ack, the race needs both",
             stress_cu_data,
             stress_cu_ack
             ));
  stress_finish(prefetch_asked - asked_before);
endtask

// 5. PATROL SCRUB IN GATED BANKS
// Banks 1 to 3 hold a clean MRAM line in every set, and in set 5 that line has two flipped bits
// in every MRAM row. Their clocks stop before scrub_en is set, and no request goes to them
// afterwards (WINDOW 255 keeps decision updates away). The interval counts on the ungated clock
// and its expiry wakes the bank, so each gated bank must keep reading its lines at the
// programmed rate, correct the flipped line, and stop its clock again between reads. With one
// line per set a slot after that line finds no valid way and reads no data, so at least every
// second slot reads MRAM. Each gated bank must therefore make between
//   window / (2 * (interval + GATE_SCRUB_WAKE)) - 2  and  window / interval + 2
// MRAM reads, and its clock must be stopped in at least half of the window.
localparam int GATE_SCRUB_WAKE = 16;  // cycles a woken bank may take to start its scrub read

task automatic bank_edges(output longint edges[NUM_BANKS]);
  /*verilator no_inline_task*/
  foreach (edges[b]) edges[b] = bank_clock_edges[b];
endtask

function automatic longint bank_mram_reads(input int bank);
  /*verilator no_inline_task*/
  longint total;
  total = 0;
  for (int s = 0; s < MRAM_SUBARRAYS; s++) total += bt_mram_inject_pkg::reads_done[bank*8+s];
  return total;
endfunction

task automatic test_gate_scrub();
  /*verilator no_inline_task*/
  line_t flipped[NUM_BANKS];
  longint edges_start[NUM_BANKS], edges_end[NUM_BANKS];
  longint reads_start[NUM_BANKS], reads_end[NUM_BANKS];
  logic [63:0] corrected_start, corrected_end;
  logic [31:0] info;
  longint unused, window_start, window, lowest, highest;
  result_t r;
  bit error;
  int interval;
  if (!$value$plusargs("SCRUB_INTERVAL=%d", interval)) interval = 200;
  if (!$value$plusargs("WINDOW_CYCLES=%d", window)) window = 20000;

  apb_write(WINDOW_ADDR, 32'd255, error);
  apb_write(STRESS_GATE_IDLE_ADDR, 32'd4, error);
  apb_write(SCRUB_INTERVAL_ADDR, 32'(interval), error);
  apb_write(STRESS_WQ_THRESHOLD_ADDR, 32'd31, error);  // every fill to MRAM
  for (int set = 0; set < SETS_PER_BANK; set++) begin
    for (int b = 1; b < NUM_BANKS; b++) begin
      line_t x;
      x = make_line(b, set, 64'h8000 + 64'(16 * set + b));
      if (set == 5) flipped[b] = x;
      void'(push_cmd(b, new_cmd(CMD_LOAD, x)));
      void'(push_cmd(b, new_cmd(CMD_EVICT, x)));
    end
  end
  wait_quiet();
  apb_write(STRESS_WQ_THRESHOLD_ADDR, 32'd12, error);
  for (int b = 1; b < NUM_BANKS; b++) flip_mram_set(flipped[b], 2, 13 + 50 * b);
  wait_quiet();
  apb_write(ERR_COUNT_ADDR, 0, error);
  apb_write(INT_STATUS_ADDR, 32'h7F, error);

  // gate first, then start the scrub, so every scrub read of the window needs a wake
  apb_write(CTRL_ADDR, STRESS_CTRL_GATING, error);
  tick(200);
  read_counter(12, corrected_start, unused);
  bank_edges(edges_start);
  foreach (reads_start[b]) reads_start[b] = bank_mram_reads(b);
  apb_write(CTRL_ADDR, STRESS_CTRL_GATING | STRESS_CTRL_SCRUB, error);
  window_start = cycle;
  tick(int'(window));
  apb_write(CTRL_ADDR, STRESS_CTRL_GATING, error);
  bank_edges(edges_end);
  foreach (reads_end[b]) reads_end[b] = bank_mram_reads(b);
  read_counter(12, corrected_end, unused);
  apb_read(ERR_INFO_ADDR, info, error);

  lowest  = window / (2 * (interval + GATE_SCRUB_WAKE)) - 2;
  highest = window / interval + 2;
  for (int b = 1; b < NUM_BANKS; b++) begin
    longint ran, reads;
    ran   = edges_end[b] - edges_start[b];
    reads = reads_end[b] - reads_start[b];
    $display(
        "GATE_SCRUB bank %0d: SCRUB_INTERVAL %0d, %0d MRAM reads in %0d cycles (expected %0d to %0d), clock ran %0d cycles",
        b, interval, reads, cycle - window_start, lowest, highest, ran);
    soft_check(reads >= lowest && reads <= highest, $sformatf(
               "gated idle bank %0d made %0d MRAM reads in %0d cycles at SCRUB_INTERVAL %0d, expected %0d to %0d",
               b,
               reads,
               cycle - window_start,
               interval,
               lowest,
               highest
               ));
    soft_check(ran * 2 <= cycle - window_start, $sformatf(
               "bank %0d clock ran %0d of %0d cycles with only scrub reads to do",
               b,
               ran,
               cycle - window_start
               ));
  end
  $display("GATE_SCRUB counter 12 rose by %0d, ERR_INFO %h", corrected_end - corrected_start,
           info);
  soft_check(corrected_end - corrected_start >= NUM_BANKS - 1 && info[0], $sformatf(
             "counter 12 rose by %0d and ERR_INFO is %h: the flipped lines of the gated banks were not all found by the scrub",
             corrected_end - corrected_start,
             info
             ));

  // scrub_en cleared: the gated banks stay stopped
  tick(300);
  bank_edges(edges_start);
  tick(1000);
  bank_edges(edges_end);
  for (int b = 1; b < NUM_BANKS; b++) begin
    soft_check(edges_end[b] - edges_start[b] < 20, $sformatf(
               "bank %0d clock ran %0d of 1000 cycles after scrub_en was cleared",
               b,
               edges_end[b] - edges_start[b]
               ));
  end

  // the corrected lines read back with memory's data
  for (int b = 1; b < NUM_BANKS; b++) begin
    load(0, flipped[b], r);
    evict(0, flipped[b], r);
  end
  apb_write(CTRL_ADDR, 32'h0, error);
  wait_quiet();
  end_check();
endtask

// The block is never quiet while scrub runs, so wait for the cores and a fixed time.
task automatic wait_quiet_scrubbing();
  /*verilator no_inline_task*/
  wait_idle();
  tick(400);
endtask

// 6. COUNTER 7 AND 4 ON DIRECTED FLOWS
// Each flow runs from a quiet block, and the counters must move as the ports did: counter 7 by
// the snoops the cores accepted, counter 4 by the AXI reads of the flow.
task automatic snoop_count_flow(input string what, input line_t x, input int kind);
  /*verilator no_inline_task*/
  logic [63:0] snoops_before, snoops_after, misses_before, misses_after;
  longint port_snoops, port_reads, unused;
  result_t r;
  bit done;
  case (kind)
    0: begin
      load(0, x, r);
      load(1, x, r);
      load(2, x, r);
    end
    1: load(0, x, r);
    2: begin
      load(0, x, r);
      load(1, x, r);
    end
    default: begin
      store(0, x, r);
      wait_quiet();
      maint_set(MAINT_CLEAN_INV_SET_WAY, x, {what, ": drop the L2 copy"}, done);
    end
  endcase
  wait_quiet();
  read_counter(7, snoops_before, unused);
  read_counter(4, misses_before, unused);
  port_snoops = stress_snoops;
  port_reads  = stress_reads;
  case (kind)
    0: store(3, x, r);
    1: load(3, x, r);
    2: atomic(0, addr_of(x), AMO_ADD, 1, 64'd1, 0, r);
    default: store(1, x, r);
  endcase
  wait_quiet();
  read_counter(7, snoops_after, unused);
  read_counter(4, misses_after, unused);
  port_snoops = stress_snoops - port_snoops;
  port_reads  = stress_reads - port_reads;
  $display(
      "%s: %s: %0d snoops at the ports, counter 7 moved by %0d; %0d AXI reads, counter 4 moved by %0d",
      test_name, what, port_snoops, snoops_after - snoops_before, port_reads,
      misses_after - misses_before);
  soft_check(longint'(snoops_after - snoops_before) == port_snoops, $sformatf(
             "%s: counter 7 moved by %0d, the cores accepted %0d snoops",
             what,
             snoops_after - snoops_before,
             port_snoops
             ));
  soft_check(longint'(misses_after - misses_before) == port_reads, $sformatf(
             "%s: counter 4 moved by %0d, the flow made %0d AXI reads",
             what,
             misses_after - misses_before,
             port_reads
             ));
endtask

task automatic test_snoop_count();
  /*verilator no_inline_task*/
  snoop_count_flow("ReadUnique with three S holders", fresh_line(), 0);
  snoop_count_flow("ReadShared with an E holder", fresh_line(), 1);
  snoop_count_flow("Atomic with the requester and another core in S", fresh_line(), 2);
  snoop_count_flow("ReadUnique of a line only in another core's M copy", fresh_line(), 3);
  end_check();
endtask
