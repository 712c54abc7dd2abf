// PREDICTOR MONITOR
// The reference predictor takes the events the predictor accepts on the bank-to-predictor
// interfaces inside bt_l2, in bank order within a cycle. Its configuration follows the APB
// writes to WINDOW, INC and the energy weights.
localparam logic [11:0] WINDOW_ADDR = 12'h018;
localparam logic [11:0] INC_ADDR = 12'h028;
localparam logic [11:0] PRED_INDEX_ADDR = 12'h0A0;
localparam logic [11:0] PRED_DATA_ADDR = 12'h0A4;
localparam logic [11:0] PERF_ADDR = 12'h0C0;
localparam int PRED_SETTLE = 16;

logic         [NUM_BANKS-1:0] place_valid;
logic         [NUM_BANKS-1:0] place_ready;
place_event_t                 place_event [NUM_BANKS];

for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_place_monitor
  assign place_valid[b] = u_dut.place_if[b].event_valid;
  assign place_ready[b] = u_dut.place_if[b].event_ready;
  assign place_event[b] = u_dut.place_if[b].event_data;
end

bt_ref_place_pkg::bt_ref_place place_model;
place_cfg_t  place_cfg;

initial begin
  place_model = new();
  place_cfg   = bt_ref_place_pkg::default_cfg();
end

function automatic void place_cfg_write(input logic [11:0] addr, input logic [31:0] data,
                                        input logic [3:0] strobe);
  /*verilator no_inline_task*/
  logic [31:0] word;
  case (addr)
    WINDOW_ADDR: if (strobe[0]) place_cfg.window = data[7:0];
    INC_ADDR: begin
      if (strobe[0]) place_cfg.inc_ro = data[7:0];
      if (strobe[1]) place_cfg.inc_wo = data[15:8];
      if (strobe[2]) place_cfg.inc_rw = data[23:16];
    end
    default: begin
      if (addr >= 12'h030 && addr <= 12'h04C) begin
        logic [ENERGY_WEIGHT_W-1:0] weights[8];
        int n;
        weights = '{
            place_cfg.e_sram_rd,
            place_cfg.e_sram_wr,
            place_cfg.e_mram_rd,
            place_cfg.e_mram_wr,
            place_cfg.e_tag_rd,
            place_cfg.e_tag_wr,
            place_cfg.e_mem_rd,
            place_cfg.e_mem_wr
        };
        n = int'((addr - 12'h030) >> 2);
        word = {16'b0, weights[n]};
        for (int i = 0; i < 2; i++) if (strobe[i]) word[8*i+:8] = data[8*i+:8];
        weights[n] = word[15:0];
        place_cfg.e_sram_rd = weights[0];
        place_cfg.e_sram_wr = weights[1];
        place_cfg.e_mram_rd = weights[2];
        place_cfg.e_mram_wr = weights[3];
        place_cfg.e_tag_rd = weights[4];
        place_cfg.e_tag_wr = weights[5];
        place_cfg.e_mem_rd = weights[6];
        place_cfg.e_mem_wr = weights[7];
      end
    end
  endcase
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    place_model.reset();
    place_cfg = bt_ref_place_pkg::default_cfg();
  end else begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (place_valid[b] && place_ready[b]) place_model.apply(place_event[b], place_cfg);
    end
    if (psel && penable && pready && pwrite && !pslverr) place_cfg_write(paddr, pwdata, pstrb);
  end
end

task automatic set_learned();
  /*verilator no_inline_task*/
  logic [31:0] value;
  bit error;
  apb_read(CTRL_ADDR, value, error);
  apb_write(CTRL_ADDR, value | 32'h1, error);
  $display("%s: CTRL.place_mode set", test_name);
endtask

function automatic int signature_of(input int core, input logic [PC_W-1:0] pc);
  /*verilator no_inline_task*/
  return (core << 8) | int'(pc[7:0] ^ {4'b0, pc[11:8]});
endfunction

// PREDICTOR ENTRIES OVER APB
// Every entry the model touched, or a sample of at most +PRED_SAMPLES of them, and a few it
// never touched. Training must have stopped.
task automatic check_pred_data(input int samples);
  /*verilator no_inline_task*/
  int touched_entries[$];
  int untouched[$];
  int picks[$];
  int step;
  int mismatches;
  bit error;
  foreach (place_model.touched[i]) begin
    if (place_model.touched[i]) touched_entries.push_back(i);
    else untouched.push_back(i);
  end
  step = (samples > 0 && touched_entries.size() > samples) ? touched_entries.size() / samples : 1;
  for (int k = 0; k < touched_entries.size(); k += step) picks.push_back(touched_entries[k]);
  for (int k = 0; k < 4 && untouched.size() > 0; k++) begin
    picks.push_back(untouched[k*untouched.size()/4]);
  end

  mismatches = 0;
  foreach (picks[k]) begin
    logic [2:0][31:0] seen;
    string diff;
    apb_write(PRED_INDEX_ADDR, 32'(picks[k]), error);
    tick(PRED_SETTLE);
    for (int w = 0; w < 3; w++) apb_read(PRED_DATA_ADDR + 12'(4 * w), seen[w], error);
    diff = bt_ref_place_pkg::pred_data_diff(seen, place_model.pred_data(picks[k]));
    if (diff != "") begin
      mismatches++;
      if (mismatches <= 5) begin
        soft_check(0, $sformatf(
                   "PRED_DATA of entry %0d differs from the model (seen/expected):%s",
                   picks[k],
                   diff
                   ));
      end
    end
  end
  soft_check(mismatches == 0, $sformatf(
             "%0d of %0d predictor entries differ in PRED_DATA", mismatches, picks.size()));
  $display("%s: %0d predictor events, %0d entries touched, %0d read back, %0d differ", test_name,
           place_model.applied, touched_entries.size(), picks.size(), mismatches);
endtask

// PLACEMENT TRAFFIC
// Each core has PCs of four kinds, and each kind works on its own lines, so that the signature
// stored with a line only sees accesses of its kind: loads only, atomics and stores, a mix of
// loads, stores and Evicts, and loads of lines that are never used again.
typedef enum int {
  KIND_READ,
  KIND_WRITE,
  KIND_MIXED,
  KIND_SCAN
} pc_kind_e;

localparam int PCS_PER_KIND = 2;
localparam int PC_KINDS = 4;

logic [PC_W-1:0] place_pc[NUM_CORES][PC_KINDS][PCS_PER_KIND];
line_t kind_pool[PC_KINDS][$];
longint scan_next = 0;

function automatic void build_place_pcs();
  /*verilator no_inline_task*/
  bit used[int];
  for (int c = 0; c < NUM_CORES; c++) begin
    for (int k = 0; k < PC_KINDS; k++) begin
      for (int i = 0; i < PCS_PER_KIND; i++) begin
        logic [PC_W-1:0] pc;
        do pc = PC_W'($urandom); while (used.exists(signature_of(c, pc)));
        used[signature_of(c, pc)] = 1;
        place_pc[c][k][i] = pc;
      end
    end
  end
endfunction

function automatic void build_kind_pools(input int lines_per_kind);
  /*verilator no_inline_task*/
  for (int k = 0; k < PC_KINDS; k++) begin
    kind_pool[k].delete();
    for (int i = 0; i < lines_per_kind; i++) begin
      kind_pool[k].push_back(make_line(i % NUM_BANKS, (i / NUM_BANKS) % 4 + 4 * k,
                                       64'h30_0000 + 64'(k * 4096 + i)));
    end
  end
endfunction

function automatic cmd_t legal_atomic(input line_t line, input logic [PC_W-1:0] pc);
  /*verilator no_inline_task*/
  cmd_t cmd;
  int offset;
  cmd = new_cmd(CMD_ATOMIC, line);
  cmd.pc = pc;
  cmd.size64 = $urandom_range(1);
  offset = cmd.size64 ? 8 * $urandom_range(7) : 4 * $urandom_range(15);
  cmd.addr[OFFSET_W-1:0] = 6'(offset);
  cmd.amo_op = 4'($urandom_range(AMO_UMAX));
  cmd.swap = {$urandom, $urandom};
  return cmd;
endfunction

function automatic cmd_t place_cmd(input int core);
  /*verilator no_inline_task*/
  pc_kind_e kind;
  logic [PC_W-1:0] pc;
  line_t line;
  cmd_t cmd;
  int pick;
  kind = pc_kind_e'($urandom_range(PC_KINDS - 1));
  pc = place_pc[core][kind][$urandom_range(PCS_PER_KIND - 1)];
  if (kind == KIND_SCAN) begin
    scan_next++;
    line = make_line(int'(scan_next % NUM_BANKS), int'(scan_next / NUM_BANKS) % SETS_PER_BANK,
                     64'h40_0000 + scan_next);
  end else begin
    line = kind_pool[kind][$urandom_range(kind_pool[kind].size() - 1)];
  end
  pick = $urandom_range(99);
  case (kind)
    KIND_READ: cmd = new_cmd(pick < 70 ? CMD_LOAD : CMD_EVICT, line);
    KIND_WRITE: begin
      if (pick < 60) cmd = legal_atomic(line, pc);
      else if (pick < 85) cmd = new_cmd(CMD_STORE, line);
      else cmd = new_cmd(CMD_EVICT, line);
    end
    KIND_MIXED: begin
      if (pick < 40) cmd = new_cmd(CMD_LOAD, line);
      else if (pick < 70) cmd = new_cmd(CMD_STORE, line);
      else cmd = new_cmd(CMD_EVICT, line);
    end
    default: cmd = new_cmd(CMD_LOAD, line);
  endcase
  cmd.pc = pc;
  return cmd;
endfunction

task automatic place_traffic(input int ops_per_core);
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
          void'(push_cmd(c, place_cmd(c)));
          remaining[c]--;
        end
      end
    end
    tick();
  end while (busy);
  for (int c = 0; c < NUM_CORES; c++) void'(push_cmd(c, new_cmd(CMD_FLUSH, '0)));
  wait_quiet();
endtask

// FILL REGION PROBES
// With the block quiet, the decision copy of every bank equals the model's decision. A probe
// fills a fresh line with one request of the signature, and a second request from another core
// shows the region through the event counters: read hits in SRAM or MRAM (counters 0 and 1),
// write hits (2 and 3), or a bypassed fill (11) and a second miss (4).
localparam int PROBE_COUNTERS = 16;

int dead_probes = 0;
int dead_allocations = 0;
int probes_done = 0;
int round_probes[NUM_BANKS];
int round_dead_allocations[NUM_BANKS];

task automatic read_counters_lo(output logic [31:0] values[PROBE_COUNTERS]);
  /*verilator no_inline_task*/
  bit error;
  for (int n = 0; n < PROBE_COUNTERS; n++) apb_read(event_lo_addr(n), values[n], error);
endtask

typedef enum int {
  REGION_SRAM,
  REGION_MRAM,
  REGION_BYPASS,
  REGION_UNKNOWN
} region_e;

function automatic string decision_text(input place_decision_t d);
  /*verilator no_inline_task*/
  return $sformatf("valid %0d mram %0d dead %0d", d.valid, d.mram, d.dead);
endfunction

// The queues of a quiet block drain within a few cycles, the decision copies follow the entry
// and the counters follow the events, all well inside the wait.
task automatic probe_settle();
  /*verilator no_inline_task*/
  wait_idle();
  tick(100);
endtask

// kind 0: ReadShared miss, 1: Atomic miss, 2: ReadUnique miss
task automatic probe_fill(input int core, input logic [PC_W-1:0] pc, input int kind);
  /*verilator no_inline_task*/
  logic [31:0] start_counts[PROBE_COUNTERS], end_counts[PROBE_COUNTERS];
  place_decision_t decision;
  region_e expected, seen;
  bit static_mram;
  logic [31:0] sram_hits, mram_hits;
  int other, signature;
  line_t x;
  cmd_t cmd;
  result_t r;

  x = fresh_line();
  other = (core + 1 + $urandom_range(NUM_CORES - 2)) % NUM_CORES;
  signature = signature_of(core, pc);
  decision = place_model.decision(signature);
  static_mram = (kind == 0);
  if (decision.dead) expected = REGION_BYPASS;
  else if (decision.valid) expected = decision.mram ? REGION_MRAM : REGION_SRAM;
  else expected = static_mram ? REGION_MRAM : REGION_SRAM;

  read_counters_lo(start_counts);
  case (kind)
    0: begin
      cmd = new_cmd(CMD_LOAD, x);
      cmd.pc = pc;
      run(core, cmd, r);
      evict(core, x, r);
      probe_settle();
      load(other, x, r);
      evict(other, x, r);
    end
    1: begin
      run(core, legal_atomic(x, pc), r);
      probe_settle();
      run(other, legal_atomic(x, 12'($urandom)), r);
    end
    default: begin
      cmd = new_cmd(CMD_STORE, x);
      cmd.pc = pc;
      run(core, cmd, r);
      probe_settle();
      evict(core, x, r);
    end
  endcase
  probe_settle();
  read_counters_lo(end_counts);

  // the second access of kind 0 is a read, of kinds 1 and 2 a write
  sram_hits = (kind == 0) ? end_counts[0] - start_counts[0] : end_counts[2] - start_counts[2];
  mram_hits = (kind == 0) ? end_counts[1] - start_counts[1] : end_counts[3] - start_counts[3];
  if (end_counts[11] != start_counts[11]) seen = REGION_BYPASS;
  else if (sram_hits != 0 && mram_hits == 0) seen = REGION_SRAM;
  else if (mram_hits != 0 && sram_hits == 0) seen = REGION_MRAM;
  else seen = REGION_UNKNOWN;

  probes_done++;
  round_probes[bank_of_line(x)]++;
  if (expected == REGION_BYPASS) begin
    // one bypass decision in 16 of a bank allocates by the static rule
    dead_probes++;
    if (seen != REGION_BYPASS) begin
      dead_allocations++;
      round_dead_allocations[bank_of_line(x)]++;
    end
    soft_check(seen == REGION_BYPASS || seen == (static_mram ? REGION_MRAM : REGION_SRAM),
               $sformatf(
               "probe %0d core %0d pc %h (entry %0d, %s) kind %0d: fill seen as %s",
               probes_done,
               core,
               pc,
               signature,
               decision_text(
                   decision
               ),
               kind,
               seen.name()
               ));
  end else begin
    soft_check(seen == expected, $sformatf(
               "probe %0d core %0d pc %h (entry %0d, %s) kind %0d: fill seen as %s, expected %s",
               probes_done,
               core,
               pc,
               signature,
               decision_text(
                   decision
               ),
               kind,
               seen.name(),
               expected.name()
               ));
  end
endtask

// A probe makes at most two bypass decisions in its bank, the fill and the other core's access,
// and nothing else fills while the probes run. With p probes of a bank in one round its 4-bit
// bypass counter therefore advances at most 2p times and passes 15 at most ceil(2p / 16) times,
// wherever the traffic before the round left it, so no more dead fills may allocate.
task automatic check_round_allocations();
  for (int b = 0; b < NUM_BANKS; b++) begin
    soft_check(round_dead_allocations[b] <= (2 * round_probes[b] + 15) / 16, $sformatf(
               "bank %0d: %0d dead-signature fills allocated in a round of %0d probes",
               b,
               round_dead_allocations[b],
               round_probes[b]
               ));
    round_probes[b] = 0;
    round_dead_allocations[b] = 0;
  end
endtask

task automatic probe_every_signature();
  /*verilator no_inline_task*/
  for (int c = 0; c < NUM_CORES; c++) begin
    for (int k = 0; k < PC_KINDS; k++) begin
      for (int i = 0; i < PCS_PER_KIND; i++) begin
        probe_fill(c, place_pc[c][k][i], (k == KIND_WRITE) ? 1 : (k == KIND_MIXED) ? 2 : 0);
      end
    end
  end
  check_round_allocations();
endtask

// READ REUSE
// Each core gets one more PC whose lines are filled by a load and then read by two other cores,
// one line at a time with the block quiet, so every fill of the PC is followed by two L2 read
// hits. At the reset weights a fill favours SRAM (its window ends with the long terms) and a read
// hit favours MRAM, so with a window of one access the log weights move one increment towards
// SRAM per fill and one towards MRAM per hit, and the PC must end trained towards MRAM. A longer
// window sums a fill with its two hits, and at the reset weights the MRAM write of the fill
// costs more than the two hits save, so the expected region then comes from the reference model
// alone, which the probes and the PRED_DATA comparison check.
localparam int REUSE_LINES = 4;

logic [PC_W-1:0] reuse_pc[NUM_CORES];

task automatic read_reuse(input int window);
  bit used[int];
  result_t r;
  foreach (place_pc[c, k, i]) used[signature_of(c, place_pc[c][k][i])] = 1;
  for (int c = 0; c < NUM_CORES; c++) begin
    do reuse_pc[c] = PC_W'($urandom); while (used.exists(signature_of(c, reuse_pc[c])));
    used[signature_of(c, reuse_pc[c])] = 1;
    for (int n = 0; n < REUSE_LINES; n++) begin
      line_t x;
      cmd_t cmd;
      x = fresh_line();
      cmd = new_cmd(CMD_LOAD, x);
      cmd.pc = reuse_pc[c];
      run(c, cmd, r);
      evict(c, x, r);
      for (int k = 1; k <= 2; k++) begin
        load((c + k) % NUM_CORES, x, r);
        evict((c + k) % NUM_CORES, x, r);
      end
    end
  end
  probe_settle();
  for (int c = 0; c < NUM_CORES; c++) begin
    place_decision_t decision;
    decision = place_model.decision(signature_of(c, reuse_pc[c]));
    if (window == 1)
      soft_check(decision.valid && decision.mram && !decision.dead, $sformatf(
               "read reuse: core %0d pc %h (entry %0d) is %s, expected trained towards MRAM",
               c,
               reuse_pc[c],
               signature_of(
                   c, reuse_pc[c]
               ),
               decision_text(
                   decision
               )
               ));
    probe_fill(c, reuse_pc[c], 0);
  end
  check_round_allocations();
endtask

// LEARNED PLACEMENT
task automatic test_place();
  /*verilator no_inline_task*/
  int ops, rounds, window;
  bit error;
  place_decision_t decision;
  int kinds_seen[8];
  if (!$value$plusargs("OPS=%d", ops)) ops = 400;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 3;
  if (!$value$plusargs("PLACE_WINDOW=%d", window)) window = 4;
  apb_write(WINDOW_ADDR, 32'(window), error);
  apb_write(CTRL_ADDR, 32'h1, error);
  build_place_pcs();
  build_kind_pools(SETS_PER_BANK <= 64 ? 96 : 256);

  // an untrained predictor places by the static rule
  foreach (round_probes[b]) begin
    round_probes[b] = 0;
    round_dead_allocations[b] = 0;
  end
  probe_every_signature();
  for (int round = 0; round < rounds; round++) begin
    place_traffic(ops);
    $display("%s: round %0d of placement traffic done at cycle %0d", test_name, round, cycle);
    probe_every_signature();
  end

  // the run must have reached every kind of decision
  foreach (kinds_seen[d]) kinds_seen[d] = 0;
  for (int c = 0; c < NUM_CORES; c++) begin
    for (int k = 0; k < PC_KINDS; k++) begin
      for (int i = 0; i < PCS_PER_KIND; i++) begin
        decision = place_model.decision(signature_of(c, place_pc[c][k][i]));
        kinds_seen[3'(decision)]++;
      end
    end
  end
  $display("%s: decisions (valid,mram,dead) %p, %0d probes, %0d dead, %0d of them allocated",
           test_name, kinds_seen, probes_done, dead_probes, dead_allocations);
  // With a window of one access a read PC of the random rounds ends towards MRAM only if its
  // lines are hit in the L2 more often than they are filled, which these rounds do not make
  // sure of, so then only the read reuse PCs must be trained towards MRAM.
  if (window > 1)
    soft_check(kinds_seen[3'b110] + kinds_seen[3'b111] > 0, "no signature trained towards MRAM");
  soft_check(kinds_seen[3'b100] + kinds_seen[3'b101] > 0, "no signature trained towards SRAM");
  read_reuse(window);
  check_pred_data(0);
  end_check();
endtask

// PREFETCH MODEL
// The reference prefetcher of dv/ref, fed with the ReadShared requests accepted at each core's
// request channel while the model's prefetch_en is set. It counts the prefetches asked for,
// which PERF[2] and PERF[3] must add up to, and names their lines.
bt_ref_prefetch_pkg::bt_ref_prefetch prefetch_model = new();
bit      prefetch_enabled = 0;
longint  prefetch_asked = 0;
bit      prefetch_target[line_t];  // lines asked for
longint  demand_seen[line_t];  // first cycle a demand request for the line was accepted
longint  ar_seen[line_t];  // first AR for the line

function automatic int stream_of(input logic [PC_W-1:0] pc);
  /*verilator no_inline_task*/
  return bt_ref_prefetch_pkg::bt_ref_prefetch::stream_of(pc);
endfunction

function automatic void prefetch_clear();
  /*verilator no_inline_task*/
  prefetch_model.clear();
endfunction

function automatic void prefetch_train(input int core, input line_t line,
                                       input logic [PC_W-1:0] pc);
  /*verilator no_inline_task*/
  longint target;
  if (prefetch_model.train(core, longint'(line), pc, target)) begin
    prefetch_asked++;
    prefetch_target[line_t'(target)] = 1;
  end
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    prefetch_enabled = 0;
    prefetch_clear();
  end else begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (core_req_valid[c] && core_req_ready[c] && core_req_last[c]) begin
        line_t line;
        line = line_of_addr(core_req_addr[c]);
        if (core_req_opcode[c] != REQ_WRITE_BACK && core_req_opcode[c] != REQ_EVICT &&
            !demand_seen.exists(line)) begin
          demand_seen[line] = cycle;
        end
        if (prefetch_enabled && core_req_opcode[c] == REQ_READ_SHARED) begin
          prefetch_train(c, line, core_req_pc[c]);
        end
      end
    end
    if (m_axi_arvalid && m_axi_arready && !ar_seen.exists(line_of_addr(m_axi_araddr))) begin
      ar_seen[line_of_addr(m_axi_araddr)] = cycle;
    end
    if (psel && penable && pready && pwrite && !pslverr && paddr == CTRL_ADDR && pstrb[0]) begin
      prefetch_enabled = pwdata[1];
      if (!pwdata[1]) prefetch_clear();
    end
  end
end

// PREFETCH AT THE TOP
// Stride load streams, one load per stream at a time and the block idle between steps, so that
// every prefetch that was sent has filled before its line is demanded.
task automatic read_perf(input int n, output logic [31:0] value);
  /*verilator no_inline_task*/
  bit error;
  apb_read(PERF_ADDR + 12'(4 * n), value, error);
endtask

typedef struct {
  int              core;
  logic [PC_W-1:0] pc;
  longint          next;
  int              stride;
} load_stream_t;

// A PC for each wanted stream index, distinct per core
function automatic logic [PC_W-1:0] pc_for_stream(input int s, input int salt);
  /*verilator no_inline_task*/
  logic [PC_W-1:0] pc;
  do pc = PC_W'($urandom); while (stream_of(pc) != s || pc[1:0] == 2'(salt));
  return pc;
endfunction

task automatic play_streams(ref load_stream_t streams[$], input int steps,
                            output int demanded, output int expected_hits);
  /*verilator no_inline_task*/
  demanded = 0;
  expected_hits = 0;
  for (int step = 0; step < steps; step++) begin
    foreach (streams[i]) begin
      cmd_t cmd;
      line_t line;
      line = line_t'(streams[i].next);
      cmd = new_cmd(CMD_LOAD, line);
      cmd.pc = streams[i].pc;
      if (!demand_seen.exists(line)) begin
        demanded++;
        if (ar_seen.exists(line)) expected_hits++;
      end
      void'(push_cmd(streams[i].core, cmd));
      streams[i].next += streams[i].stride;
    end
    wait_idle();
    tick(150);
  end
endtask

function automatic void add_stream(ref load_stream_t streams[$], input int core,
                                   input logic [PC_W-1:0] pc, input longint page,
                                   input int start, input int stride);
  /*verilator no_inline_task*/
  streams.push_back('{core: core, pc: pc, next: page * 64 + start, stride: stride});
endfunction

task automatic test_prefetch();
  /*verilator no_inline_task*/
  load_stream_t streams[$], later[$];
  logic [31:0] sent[2], dropped[2];
  logic [31:0] start_counts[PROBE_COUNTERS], end_counts[PROBE_COUNTERS];
  longint asked_before;
  int demanded, expected_hits, steps;
  int ar_before;
  bit error;
  result_t r;
  if (!$value$plusargs("STEPS=%d", steps)) steps = 12;
  prefetch_clear();

  // two streams per core on streams 0 and 1, two strides each
  for (int c = 0; c < NUM_CORES; c++) begin
    add_stream(streams, c, pc_for_stream(0, c), 64'h5_0000 + 64'(16 * c), 3, 1 + c % 2);
    add_stream(streams, c, pc_for_stream(1, c), 64'h5_0001 + 64'(16 * c), 60, -1 - (c / 2));
  end

  apb_write(CTRL_ADDR, 32'h2, error);
  tick(8);
  read_perf(2, sent[0]);
  read_perf(3, dropped[0]);
  read_counters_lo(start_counts);
  asked_before = prefetch_asked;
  play_streams(streams, steps, demanded, expected_hits);
  wait_quiet();
  read_perf(2, sent[1]);
  read_perf(3, dropped[1]);
  read_counters_lo(end_counts);
  $display("%s: %0d prefetches asked, %0d sent, %0d dropped, %0d demand loads, %0d expected hits",
           test_name, prefetch_asked - asked_before, sent[1] - sent[0], dropped[1] - dropped[0],
           demanded, expected_hits);
  soft_check(longint'(sent[1] - sent[0]) + longint'(dropped[1] - dropped[0]) ==
                 prefetch_asked - asked_before, $sformatf(
             "PERF[2] + PERF[3] moved by %0d + %0d, the model asked for %0d prefetches",
             sent[1] - sent[0],
             dropped[1] - dropped[0],
             prefetch_asked - asked_before
             ));
  soft_check(prefetch_asked - asked_before == longint'(NUM_CORES * 2 * (steps - 2)), $sformatf(
             "the model asked for %0d prefetches, the streams give %0d",
             prefetch_asked - asked_before,
             NUM_CORES * 2 * (steps - 2)
             ));
  soft_check(sent[1] != sent[0], "no prefetch was sent");
  soft_check(dropped[1] == dropped[0], $sformatf(
             "%0d prefetches dropped although the block was idle between steps",
             dropped[1] - dropped[0]
             ));
  soft_check(expected_hits > 0, "no demand load found its line prefetched");
  soft_check((end_counts[0] - start_counts[0]) + (end_counts[1] - start_counts[1]) == 32'(expected_hits), $sformatf(
             "read hits moved by %0d, %0d demand loads had their line prefetched",
             (end_counts[0] - start_counts[0]) + (end_counts[1] - start_counts[1]),
             expected_hits
             ));
  soft_check(end_counts[4] - start_counts[4] == 32'(demanded - expected_hits), $sformatf(
             "demand misses moved by %0d, expected %0d", end_counts[4] - start_counts[4],
             demanded - expected_hits));

  // a prefetched line gets no snoop-filter entry for the triggering core
  foreach (streams[i]) begin
    line_t ahead;
    int before_snoops;
    ahead = line_t'(streams[i].next + streams[i].stride);
    if (!prefetch_target.exists(ahead) || !ar_seen.exists(ahead) || demand_seen.exists(ahead))
      continue;
    before_snoops = snoops_of(streams[i].core, ahead);
    store((streams[i].core + 1) % NUM_CORES, ahead, r);
    soft_check(snoops_of(streams[i].core, ahead) == before_snoops, $sformatf(
               "core %0d snooped for line %h that only its prefetcher brought in",
               streams[i].core,
               ahead
               ));
  end
  for (int c = 0; c < NUM_CORES; c++) void'(push_cmd(c, new_cmd(CMD_FLUSH, '0)));
  wait_quiet();

  // prefetch_en off: streams 2 and 3 on new pages send nothing and count nothing
  apb_write(CTRL_ADDR, 32'h0, error);
  tick(8);
  for (int c = 0; c < NUM_CORES; c++) begin
    add_stream(later, c, pc_for_stream(2, c), 64'h6_0000 + 64'(16 * c), 2, 1);
    add_stream(later, c, pc_for_stream(3, c), 64'h6_0001 + 64'(16 * c), 50, -2);
  end
  read_perf(2, sent[0]);
  read_perf(3, dropped[0]);
  ar_before = ar_seen.num();
  play_streams(later, steps, demanded, expected_hits);
  wait_quiet();
  read_perf(2, sent[1]);
  read_perf(3, dropped[1]);
  soft_check(sent[1] == sent[0] && dropped[1] == dropped[0], $sformatf(
             "with prefetch_en 0 PERF[2] moved by %0d and PERF[3] by %0d",
             sent[1] - sent[0],
             dropped[1] - dropped[0]
             ));
  soft_check(ar_seen.num() - ar_before == demanded, $sformatf(
             "with prefetch_en 0, %0d new lines read from memory for %0d demanded lines",
             ar_seen.num() - ar_before,
             demanded
             ));
  soft_check(expected_hits == 0, "a line was read from memory before its demand with prefetch_en 0");

  // back on: the first streams carry on in their pages, and every stream starts over
  apb_write(CTRL_ADDR, 32'h2, error);
  tick(8);
  foreach (streams[i]) begin
    if ((streams[i].next + 3 * streams[i].stride) >> 6 != streams[i].next >> 6) begin
      streams[i].next = (streams[i].next & ~longint'(63)) + (streams[i].stride > 0 ? 8 : 40);
    end
  end
  read_perf(2, sent[0]);
  read_perf(3, dropped[0]);
  asked_before = prefetch_asked;
  play_streams(streams, 6, demanded, expected_hits);
  wait_quiet();
  read_perf(2, sent[1]);
  read_perf(3, dropped[1]);
  soft_check(longint'(sent[1] - sent[0]) + longint'(dropped[1] - dropped[0]) ==
                 prefetch_asked - asked_before, $sformatf(
             "after prefetch_en went 0 and 1: PERF[2] + PERF[3] moved by %0d + %0d, the model asked for %0d",
             sent[1] - sent[0],
             dropped[1] - dropped[0],
             prefetch_asked - asked_before
             ));
  serial_streams();
  apb_write(CTRL_ADDR, 32'h0, error);
  end_check();
endtask

// USEFUL PREFETCHES ON A SERIAL STREAM
// One stream per core on fresh pages, one load at a time with the block idle in between, so no
// demand request competes with a prefetch and every core holds all its credits. Every prefetch
// the reference model asks for must then be sent and fill before the stream reaches its line.
// Halfway, each stream makes one load on another page, which costs it one step of confidence
// and must not end it. The useful prefetches are the model's targets that the stream demands
// later: each of those loads must be a read hit, and every other demanded line a miss.
task automatic serial_streams();
  /*verilator no_inline_task*/
  logic [31:0] sent[2], dropped[2];
  logic [31:0] start_counts[PROBE_COUNTERS], end_counts[PROBE_COUNTERS];
  longint asked_before;
  int demanded, useful, steps;
  int strides[NUM_CORES];
  bit error;
  if (!$value$plusargs("SERIAL_STEPS=%d", steps)) steps = 24;
  strides = '{1, 2, -1, 3};
  apb_write(CTRL_ADDR, 32'h2, error);
  tick(8);
  read_perf(2, sent[0]);
  read_perf(3, dropped[0]);
  read_counters_lo(start_counts);
  asked_before = prefetch_asked;
  demanded = 0;
  useful = 0;
  for (int c = 0; c < NUM_CORES; c++) begin
    logic [PC_W-1:0] pc;
    longint next;
    pc = pc_for_stream(c, c);
    next = (64'h7_0000 + 64'(16 * c)) * 64 + ((strides[c] > 0) ? 2 : 61);
    for (int step = 0; step < steps; step++) begin
      line_t line;
      cmd_t cmd;
      line = line_t'(next);
      if ((next + strides[c]) / 64 != next / 64) break;

      // one load off the stride, on another page, which must not end the stream
      if (step == steps / 2) begin
        line_t odd;
        cmd_t odd_cmd;
        odd = line_t'((64'h7_8000 + 64'(16 * c)) * 64 + 5);
        demanded++;
        if (prefetch_target.exists(odd)) useful++;
        odd_cmd = new_cmd(CMD_LOAD, odd);
        odd_cmd.pc = pc;
        void'(push_cmd(c, odd_cmd));
        wait_idle();
        tick(150);
      end

      if (!demand_seen.exists(line)) begin
        demanded++;
        if (prefetch_target.exists(line)) useful++;
      end
      cmd = new_cmd(CMD_LOAD, line);
      cmd.pc = pc;
      void'(push_cmd(c, cmd));
      wait_idle();
      tick(150);
      next += strides[c];
    end
  end
  wait_quiet();
  read_perf(2, sent[1]);
  read_perf(3, dropped[1]);
  read_counters_lo(end_counts);
  $display(
      "PREFETCH serial streams: %0d demanded lines, %0d useful prefetches by the model, %0d asked, PERF[2] %0d PERF[3] %0d, read hits %0d, demand misses %0d",
      demanded, useful, prefetch_asked - asked_before, sent[1] - sent[0], dropped[1] - dropped[0],
      (end_counts[0] - start_counts[0]) + (end_counts[1] - start_counts[1]),
      end_counts[4] - start_counts[4]);
  soft_check(useful > 0, "the serial streams gave the model no useful prefetch");
  soft_check(dropped[1] == dropped[0] && longint'(sent[1] - sent[0]) == prefetch_asked - asked_before,
             $sformatf(
             "serial streams: PERF[2] moved by %0d and PERF[3] by %0d, the model asked for %0d prefetches with the block idle",
             sent[1] - sent[0],
             dropped[1] - dropped[0],
             prefetch_asked - asked_before
             ));
  soft_check((end_counts[0] - start_counts[0]) + (end_counts[1] - start_counts[1]) == 32'(useful),
             $sformatf(
             "serial streams: read hits moved by %0d, the model gives %0d useful prefetches",
             (end_counts[0] - start_counts[0]) + (end_counts[1] - start_counts[1]),
             useful
             ));
  soft_check(end_counts[4] - start_counts[4] == 32'(demanded - useful), $sformatf(
             "serial streams: demand misses moved by %0d, expected %0d",
             end_counts[4] - start_counts[4],
             demanded - useful
             ));
endtask
