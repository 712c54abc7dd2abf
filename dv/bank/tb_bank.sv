// Bank testbench with four L1 models, a line memory and a coherence scoreboard.
module tb_bank #(
    parameter int SETS  = 16,
    parameter int BANK  = 0,
    parameter bit GATED = 0  // the bank clock runs through a clock gate
);
  import bt_pkg::*;

  // A wildcard import gives way silently to a declaration of the same name in an included test
  // file, so the package's helpers are imported by name and the memory model's controls and
  // counters always carry the package prefix.
  import tb_bank_pkg::line_t;
  import tb_bank_pkg::data_t;
  import tb_bank_pkg::cycle;
  import tb_bank_pkg::fail;
  import tb_bank_pkg::trace;
  import tb_bank_pkg::rng_seed;
  import tb_bank_pkg::rng;
  import tb_bank_pkg::below;
  import tb_bank_pkg::chance;
  import tb_bank_pkg::initial_line;
  import tb_bank_pkg::memory_line;

  // An out-of-line task that uses module variables is reported as IMPURE, because Verilator does
  // not order other logic around the task's writes. The tests drive the bank's inputs from the
  // initial block between clock edges, and the functions called by the clocked monitor and
  // driver change testbench state only, so the warning is waived here and in the included files.
  /* verilator lint_off IMPURE */

  localparam int SET_W = $clog2(SETS);
  localparam int MAX_IDS = 1 << REQ_ID_W;

  // CLOCK, RESET, DUT
  // The clock starts high, so the drivers run once before the first rising edge.
  logic clk = 1'b1;
  logic rst_n;
  bank_cfg_t cfg;
  bank_events_t events;
  err_report_t err_report;
  logic [1:0] err_lost;
  logic scrub_wake;

  always #5 clk = ~clk;

  bt_bank_port_if port_if ();
  bt_mem_if mem_if ();
  bt_place_if place_if ();
  bt_pwr_if #(
      .SET_W(SET_W),
      .TAG_W(LINE_ADDR_W - BANK_W - SET_W)
  ) pwr_if ();
  bt_maint_if #(.SET_W(SET_W)) maint_if ();

  // BANK CLOCK
  // In the gated build the gate closes after gate_idle idle cycles (two unless a test sets it)
  // with no wake source, as bt_pwr does, and the testbench's own inputs to the bank are wake
  // sources.
  logic bank_clk;
  logic gate_on;
  logic gate_open;
  logic tb_wake;
  logic extra_wake;  // wake pulses with no input behind them
  logic [15:0] gate_idle = 16'd2;

  assign tb_wake = port_if.req_valid || port_if.srsp_valid || pwr_if.step_valid
      || pwr_if.quiesce_req || pwr_if.tag_rd_valid || pwr_if.tag_wr_valid || maint_if.op_valid;

  if (GATED) begin : g_gated
    bt_pwr_gate u_idle_gate (
        .clk      (clk),
        .rst_n    (rst_n),
        .gate_en  (gate_on),
        .gate_idle(gate_idle),
        .bank_idle(pwr_if.bank_idle),
        .wake     (scrub_wake || tb_wake || extra_wake),
        .clock_en (gate_open)
    );

    bt_clock_gate u_clock_gate (
        .clk_i        (clk),
        .enable_i     (gate_open),
        .test_enable_i(1'b0),
        .clk_o        (bank_clk)
    );
  end else begin : g_free
    assign bank_clk  = clk;
    assign gate_open = 1'b1;
  end

  bt_bank #(
      .SETS(SETS)
  ) dut (
      .clk     (bank_clk),
      .clk_free(clk),
      .rst_n   (rst_n),
      .bank_id (BANK_W'(BANK)),
      .port_if (port_if.bank),
      .mem_if  (mem_if.bank),
      .place_if(place_if.bank),
      .pwr_if  (pwr_if.bank),
      .maint_if(maint_if.bank),
      .cfg       (cfg),
      .events    (events),
      .err_report(err_report),
      .err_lost  (err_lost),
      .scrub_wake(scrub_wake)
  );

  tb_bank_memory #(.BANK(BANK)) memory_model (
      .clk   (clk),
      .rst_n (rst_n),
      .mem_if(mem_if.axi)
  );

  bt_tb_watchdog #(.MAX_CYCLES(2_000_000)) watchdog (.clk(clk));

  // DECISION UPDATES
  // Quiet unless a test writes the bank's copy of the decision bits.
  logic decision_write = 1'b0;
  logic [SIG_INDEX_W-1:0] decision_index = '0;
  place_decision_t decision_value = '0;

  assign place_if.update_valid = decision_write;
  assign place_if.update_index = decision_index;
  assign place_if.update_decision = decision_value;

  // UNUSED UNITS
  // pwr_if.wake carries the clock enable, as in bt_l2, for the bank checker.
  assign pwr_if.wake = gate_open;
  assign port_if.wake = 1'b1;

  // POWER AND MAINTENANCE PORTS
  // Driven by the power tests, and quiet before the first clock edge otherwise.
  initial begin
    pwr_if.pair_off_req = '0;
    pwr_if.quiesce_req = 1'b0;
    pwr_if.restore_busy = 1'b0;
    pwr_if.step_valid = 1'b0;
    pwr_if.step_op = MAINT_CLEAN_SET_WAY;
    pwr_if.step_set = '0;
    pwr_if.step_way = '0;
    pwr_if.tag_rd_valid = 1'b0;
    pwr_if.tag_rd_set = '0;
    pwr_if.tag_wr_valid = 1'b0;
    pwr_if.tag_wr_set = '0;
    pwr_if.tag_wr_tag = '0;
    pwr_if.tag_wr_line_valid = '0;
    pwr_if.tag_wr_dirty = '0;
    pwr_if.tag_wr_poison = '0;
    pwr_if.tag_wr_retired = '0;
    maint_if.op_valid = 1'b0;
    maint_if.op = MAINT_CLEAN_SET_WAY;
    maint_if.set = '0;
    maint_if.way = '0;
    maint_if.line = '0;
  end

  // ADDRESSES
  function automatic line_t make_line(input int unsigned set, input int unsigned tag);
    logic [ADDR_W-1:SET_LSB] upper;
    upper = ((ADDR_W - SET_LSB)'(tag) << SET_W) | (ADDR_W - SET_LSB)'(set % SETS);
    return line_of(upper, BANK_W'(BANK));
  endfunction

  // L1 MODELS
  typedef enum logic [1:0] {
    ST_I,
    ST_S,
    ST_E,
    ST_M
  } l1_state_e;

  typedef logic [CORE_W+LINE_ADDR_W-1:0] key_t;

  function automatic key_t key(input int core, input line_t line);
    return {CORE_W'(core), line};
  endfunction

  typedef enum {
    OP_LOAD,
    OP_STORE,
    OP_EVICT,
    OP_ATOMIC,
    OP_CLEAN_SHARED,
    OP_CLEAN_INVALID,
    OP_RAW
  } op_kind_e;

  typedef struct {
    op_kind_e    kind;
    line_t       line;
    int unsigned word;
    logic [63:0] value;
    amo_op_e     amo;
    logic        size64;
    int unsigned offset;  // byte within the line, atomics only
    logic [63:0] operand;
    logic [63:0] swap;
    logic [3:0]  raw_opcode;
    bit          expect_error;
  } op_t;

  typedef struct {
    op_t             op;
    req_op_e         opcode;
    longint unsigned sent;
    longint unsigned queued;
    int unsigned     version;
  } request_t;

  typedef struct {
    snp_rsp_t        rsp;
    longint unsigned due;
  } snoop_answer_t;

  l1_state_e     l1_state      [key_t];
  data_t         l1_data       [key_t];
  data_t         wb_buffer     [key_t];
  int unsigned   pending       [key_t];  // ID of the request outstanding for this line
  bit            quiet         [key_t];  // the bank must not list this core for this line
  data_t         golden        [line_t];
  int unsigned   version       [line_t];
  int            lock_core     [line_t];  // atomic in flight
  int            held_count    [NUM_CORES];

  op_t           op_queue      [NUM_CORES] [$];
  bank_req_t     send_queue    [NUM_CORES] [$];
  request_t      outstanding   [int];  // by core * 64 + ID
  int unsigned   next_id       [NUM_CORES];
  int            credits       [NUM_CORES];
  snoop_answer_t answer_queue  [NUM_CORES] [$];
  int unsigned   ops_pushed    [NUM_CORES];
  int unsigned   ops_done      [NUM_CORES];

  // TEST CONTROLS
  bit            ready_seen = 0;
  bit            monitor_ready_seen = 0;
  longint unsigned ready_cycle;
  int unsigned   msg_ready_percent = 70;
  int unsigned   event_ready_percent = 90;
  int unsigned   send_percent = 85;
  int unsigned   answer_delay_max = 3;
  logic [NUM_CORES-1:0] answer_hold = '0;
  int unsigned   request_timeout = 30000;
  bit            poison_expected[line_t];
  bit            reserve_id0 = 0;  // ID 0 is left to prefetches, so a reply to one fails

  // RESULTS SEEN BY DIRECTED TESTS
  grant_e          last_grant   [NUM_CORES];
  longint unsigned last_latency [NUM_CORES];
  longint unsigned last_sent    [NUM_CORES];
  bit              last_poison  [NUM_CORES];
  int unsigned     snoops_to    [key_t];
  longint unsigned answer_taken_cycle[NUM_CORES];
  int unsigned     buffer_answers = 0;
  int unsigned     responses = 0;
  int unsigned     snoops = 0;
  int unsigned     requests_sent = 0;
  int unsigned     event_count[16];
  int unsigned     array_stalls = 0;
  int unsigned     place_stalls = 0;
  int unsigned     p0_passes = 0;
  place_event_t    place_log[$];
  logic            [SIG_INDEX_W-1:0] first_sig[line_t];  // signature of a line's first request
  int unsigned     messages_to[NUM_CORES];

  // GOLDEN LINE VALUES
  function automatic data_t golden_line(input line_t line);
    /*verilator no_inline_task*/
    if (golden.exists(line)) return golden[line];
    return initial_line(line);
  endfunction

  function automatic void bump(input line_t line);
    version[line] = version.exists(line) ? version[line] + 1 : 1;
  endfunction

  function automatic int unsigned version_of(input line_t line);
    return version.exists(line) ? version[line] : 0;
  endfunction

  function automatic l1_state_e state_of(input int core, input line_t line);
    key_t k = key(core, line);
    return l1_state.exists(k) ? l1_state[k] : ST_I;
  endfunction

  function automatic string line_diff(input data_t expected, input data_t seen);
    /*verilator no_inline_task*/
    for (int word = 0; word < WORDS_PER_LINE; word++)
      if (expected[word*64+:64] != seen[word*64+:64])
        return $sformatf("word %0d expected %h seen %h", word, expected[word*64+:64],
                         seen[word*64+:64]);
    return "equal";
  endfunction

  function automatic void check_data(input int core, input line_t line, input data_t seen,
                                     input string what);
    /*verilator no_inline_task*/
    data_t expected = golden_line(line);
    if (poison_expected.exists(line)) return;
    if (seen !== expected)
      fail($sformatf("%s core %0d line %h: data is not the latest value, %s", what, core, line,
                     line_diff(expected, seen)));
  endfunction

  // Single writer or many readers across the four L1 models. States change only here and in
  // the snoop and store paths, so checking at each change covers every cycle.
  function automatic void install(input int core, input line_t line, input l1_state_e state,
                                  input data_t data);
    /*verilator no_inline_task*/
    key_t k = key(core, line);
    for (int other = 0; other < NUM_CORES; other++) begin
      l1_state_e held;
      if (other == core) continue;
      held = state_of(other, line);
      if (state == ST_E && held != ST_I)
        fail($sformatf("core %0d granted E on line %h while core %0d holds it in %s", core, line,
                       other, held.name()));
      if (state == ST_S && (held == ST_E || held == ST_M))
        fail($sformatf("core %0d granted S on line %h while core %0d holds it in %s", core, line,
                       other, held.name()));
    end
    if (!l1_state.exists(k)) held_count[core]++;
    l1_state[k] = state;
    l1_data[k]  = data;
  endfunction

  function automatic void drop(input int core, input line_t line);
    /*verilator no_inline_task*/
    key_t k = key(core, line);
    if (l1_state.exists(k)) begin
      l1_state.delete(k);
      l1_data.delete(k);
      held_count[core]--;
    end
  endfunction

  function automatic void store_word(input int core, input op_t op);
    /*verilator no_inline_task*/
    key_t k = key(core, op.line);
    if (!(l1_state.exists(k) && (l1_state[k] == ST_E || l1_state[k] == ST_M)))
      fail($sformatf("core %0d stores line %h without E or M", core, op.line));
    l1_data[k][op.word*64+:64] = op.value;
    trace(op.line, $sformatf("core %0d stores word %0d", core, op.word));
    l1_state[k] = ST_M;
    golden[op.line] = l1_data[k];
    bump(op.line);
  endfunction

  // ATOMIC REFERENCE
  function automatic logic [63:0] atomic_result(input amo_op_e amo, input logic size64,
                                                input logic [63:0] old, input logic [63:0] operand,
                                                input logic [63:0] swap);
    /*verilator no_inline_task*/
    logic [63:0] result;
    if (size64) begin
      case (amo)
        AMO_SWAP: result = operand;
        AMO_ADD:  result = old + operand;
        AMO_AND:  result = old & operand;
        AMO_OR:   result = old | operand;
        AMO_XOR:  result = old ^ operand;
        AMO_SMIN: result = ($signed(old) < $signed(operand)) ? old : operand;
        AMO_SMAX: result = ($signed(old) > $signed(operand)) ? old : operand;
        AMO_UMIN: result = (old < operand) ? old : operand;
        AMO_UMAX: result = (old > operand) ? old : operand;
        AMO_CAS:  result = (old == operand) ? swap : old;
        default:  result = old;
      endcase
    end else begin
      logic [31:0] a, b;
      a = old[31:0];
      b = operand[31:0];
      case (amo)
        AMO_SWAP: result = {32'h0, b};
        AMO_ADD:  result = {32'h0, a + b};
        AMO_AND:  result = {32'h0, a & b};
        AMO_OR:   result = {32'h0, a | b};
        AMO_XOR:  result = {32'h0, a ^ b};
        AMO_SMIN: result = {32'h0, ($signed(a) < $signed(b)) ? a : b};
        AMO_SMAX: result = {32'h0, ($signed(a) > $signed(b)) ? a : b};
        AMO_UMIN: result = {32'h0, (a < b) ? a : b};
        AMO_UMAX: result = {32'h0, (a > b) ? a : b};
        AMO_CAS:  result = {32'h0, (a == b) ? swap[31:0] : a};
        default:  result = {32'h0, a};
      endcase
    end
    return result;
  endfunction

  function automatic logic [63:0] line_field(input data_t data, input int unsigned offset,
                                             input logic size64);
    return size64 ? data[offset*8+:64] : {32'h0, data[offset*8+:32]};
  endfunction

  // OPERATION START
  function automatic int unsigned allocate_id(input int core);
    /*verilator no_inline_task*/
    for (int tries = 0; tries < MAX_IDS; tries++) begin
      int unsigned id = next_id[core];
      next_id[core] = (next_id[core] + 1) % MAX_IDS;
      if (reserve_id0 && id == 0) continue;
      if (!outstanding.exists(core * MAX_IDS + int'(id))) return id;
    end
    fail($sformatf("core %0d has no free request ID", core));
    return 0;
  endfunction

  function automatic bit other_core_busy(input int core, input line_t line);
    /*verilator no_inline_task*/
    for (int other = 0; other < NUM_CORES; other++)
      if (other != core && pending.exists(key(other, line))) return 1;
    return 0;
  endfunction

  function automatic void issue(input int core, input op_t op, input req_op_e opcode);
    /*verilator no_inline_task*/
    bank_req_t req;
    request_t record;
    int unsigned id = allocate_id(core);
    key_t k = key(core, op.line);
    req = '0;
    req.core = CORE_W'(core);
    req.opcode = opcode;
    req.id = REQ_ID_W'(id);
    req.addr = {op.line, 6'b0};
    req.pc = PC_W'(rng());
    if (!first_sig.exists(op.line)) first_sig[op.line] = {req.core, req.pc[7:0] ^ {4'b0, req.pc[11:8]}};
    if (opcode == REQ_WRITE_BACK) req.data = wb_buffer[k];
    if (opcode == REQ_ATOMIC) begin
      req.addr[5:0] = 6'(op.offset);
      req.amo_op = op.amo;
      req.amo_size64 = op.size64;
      req.data[63:0] = op.operand;
      req.data[127:64] = op.swap;
    end
    record.op = op;
    record.opcode = opcode;
    record.sent = 0;
    record.queued = cycle;
    record.version = version_of(op.line);
    outstanding[core*MAX_IDS+int'(id)] = record;
    trace(op.line, $sformatf("core %0d queues %s ID %0d", core, opcode.name(), id));
    pending[k] = id;
    if (quiet.exists(k)) quiet.delete(k);
    send_queue[core].push_back(req);
  endfunction

  function automatic void complete(input int core);
    ops_done[core]++;
  endfunction

  function automatic void try_start(input int core);
    /*verilator no_inline_task*/
    op_t op;
    key_t k;
    l1_state_e state;
    if (op_queue[core].size() == 0 || send_queue[core].size() >= 4) return;
    op = op_queue[core][0];
    k = key(core, op.line);
    if (pending.exists(k)) return;
    if (lock_core.exists(op.line) && lock_core[op.line] != core) return;
    if (op.kind == OP_ATOMIC && other_core_busy(core, op.line)) return;
    state = state_of(core, op.line);
    void'(op_queue[core].pop_front());

    case (op.kind)
      OP_LOAD:
      if (state != ST_I) begin
        check_data(core, op.line, l1_data[k], "load hit");
        complete(core);
      end else issue(core, op, REQ_READ_SHARED);

      OP_STORE:
      if (state == ST_E || state == ST_M) begin
        store_word(core, op);
        complete(core);
      end else if (state == ST_S) issue(core, op, REQ_CLEAN_UNIQUE);
      else issue(core, op, REQ_READ_UNIQUE);

      OP_EVICT:
      if (state == ST_M) begin
        wb_buffer[k] = l1_data[k];
        drop(core, op.line);
        issue(core, op, REQ_WRITE_BACK);
      end else if (state != ST_I) begin
        drop(core, op.line);
        issue(core, op, REQ_EVICT);
      end else complete(core);

      OP_ATOMIC: begin
        if (!op.expect_error) lock_core[op.line] = core;
        issue(core, op, REQ_ATOMIC);
      end

      OP_CLEAN_SHARED: issue(core, op, REQ_CLEAN_SHARED);
      OP_CLEAN_INVALID: issue(core, op, REQ_CLEAN_INVALID);
      OP_RAW: issue(core, op, req_op_e'(op.raw_opcode));
      default: fail("unknown operation kind");
    endcase
  endfunction

  // RESPONSES
  function automatic void handle_response(input int core, input core_msg_t msg);
    /*verilator no_inline_task*/
    int index = core * MAX_IDS + int'(msg.id);
    request_t record;
    op_t op;
    key_t k;
    string name;
    if (!outstanding.exists(index))
      fail($sformatf("core %0d got a response with ID %0d and no request outstanding", core, msg.id));
    record = outstanding[index];
    op = record.op;
    k = key(core, op.line);
    name = $sformatf("%s response to core %0d ID %0d line %h", record.opcode.name(), core, msg.id,
                     op.line);
    last_grant[core] = msg.grant;
    last_latency[core] = cycle - record.sent;
    last_sent[core] = record.sent;
    last_poison[core] = msg.poison;
    responses++;
    trace(op.line, $sformatf("core %0d receives %s %s for %s ID %0d data %h", core, msg.rsp_op.name(),
                             msg.grant.name(), record.opcode.name(), msg.id, msg.data[63:0]));

    if (op.expect_error) begin
      if (msg.rsp_op != RSP_ACK || !msg.error)
        fail($sformatf("%s: expected Ack with error, saw %s error %0d", name, msg.rsp_op.name(),
                       msg.error));
    end else begin
      if (msg.error) fail($sformatf("%s: error bit set", name));
      if (msg.poison && !poison_expected.exists(op.line)) fail($sformatf("%s: poison set", name));
      case (record.opcode)
        REQ_READ_SHARED: begin
          if (msg.rsp_op != RSP_DATA || !(msg.grant == GRANT_S || msg.grant == GRANT_E))
            fail($sformatf("%s: expected Data with S or E, saw %s %s", name, msg.rsp_op.name(),
                           msg.grant.name()));
          check_data(core, op.line, msg.data, "ReadShared");
          install(core, op.line, msg.grant == GRANT_E ? ST_E : ST_S, msg.data);
        end
        REQ_READ_UNIQUE: begin
          if (msg.rsp_op != RSP_DATA || msg.grant != GRANT_E)
            fail($sformatf("%s: expected Data with E, saw %s %s", name, msg.rsp_op.name(),
                           msg.grant.name()));
          check_data(core, op.line, msg.data, "ReadUnique");
          install(core, op.line, ST_E, msg.data);
          store_word(core, op);
        end
        REQ_CLEAN_UNIQUE: begin
          if (msg.grant != GRANT_E)
            fail($sformatf("%s: expected grant E, saw %s", name, msg.grant.name()));
          if (msg.rsp_op == RSP_ACK) begin
            if (state_of(core, op.line) != ST_S)
              fail($sformatf("%s: Ack although the core lost its copy to a snoop", name));
            install(core, op.line, ST_E, l1_data[k]);
          end else if (msg.rsp_op == RSP_DATA) begin
            if (state_of(core, op.line) != ST_I)
              fail($sformatf("%s: Data although the core still holds the line in S", name));
            check_data(core, op.line, msg.data, "CleanUnique");
            install(core, op.line, ST_E, msg.data);
          end else fail($sformatf("%s: response type %s", name, msg.rsp_op.name()));
          store_word(core, op);
        end
        REQ_WRITE_BACK, REQ_EVICT: begin
          if (msg.rsp_op != RSP_ACK)
            fail($sformatf("%s: expected Ack, saw %s", name, msg.rsp_op.name()));
          if (wb_buffer.exists(k)) wb_buffer.delete(k);
          quiet[k] = 1;
        end
        REQ_ATOMIC: begin
          data_t line_value;
          logic [63:0] old;
          if (msg.rsp_op != RSP_ATOMIC)
            fail($sformatf("%s: expected AtomicData, saw %s", name, msg.rsp_op.name()));
          for (int other = 0; other < NUM_CORES; other++)
            if (state_of(other, op.line) != ST_I)
              fail($sformatf("%s: core %0d still holds the line after the atomic", name, other));
          line_value = golden_line(op.line);
          old = line_field(line_value, op.offset, op.size64);
          if (msg.data[63:0] !== old)
            fail($sformatf("%s: old value expected %h seen %h", name, old, msg.data[63:0]));
          if (op.size64)
            line_value[op.offset*8+:64] = atomic_result(op.amo, 1, old, op.operand, op.swap);
          else
            line_value[op.offset*8+:32] = atomic_result(op.amo, 0, old, op.operand, op.swap)[31:0];
          golden[op.line] = line_value;
          bump(op.line);
          lock_core.delete(op.line);
        end
        REQ_CLEAN_SHARED, REQ_CLEAN_INVALID: begin
          if (msg.rsp_op != RSP_ACK)
            fail($sformatf("%s: expected Ack, saw %s", name, msg.rsp_op.name()));
          if (record.version == version_of(op.line) && !poison_expected.exists(op.line) &&
              memory_line(op.line) !== golden_line(op.line))
            fail($sformatf("%s: memory is not clean after the Ack, %s", name,
                           line_diff(golden_line(op.line), memory_line(op.line))));
          if (record.opcode == REQ_CLEAN_INVALID && state_of(core, op.line) != ST_I)
            fail($sformatf("%s: the requester still holds the line", name));
        end
        default: fail($sformatf("%s: unexpected request kind", name));
      endcase
    end
    pending.delete(k);
    outstanding.delete(index);
    complete(core);
  endfunction

  // SNOOPS
  function automatic void handle_snoop(input int core, input core_msg_t msg);
    /*verilator no_inline_task*/
    line_t line = msg.line_addr;
    key_t k = key(core, line);
    snoop_answer_t answer;
    snoops++;
    snoops_to[k] = snoops_to.exists(k) ? snoops_to[k] + 1 : 1;
    if (quiet.exists(k))
      fail($sformatf("%s for line %h to core %0d, which the bank had already removed", msg.snp_op.name(),
                     line, core));
    if (!(msg.snp_op inside {SNP_SHARED, SNP_INVALID, SNP_CLEAN}))
      fail($sformatf("snoop with opcode %0d to core %0d", msg.snp_op, core));

    answer.rsp = '0;
    answer.rsp.core = CORE_W'(core);
    answer.rsp.slot = msg.snp_slot;
    answer.rsp.resp = SRSP_MISS;
    if (wb_buffer.exists(k)) begin
      answer.rsp.resp = SRSP_HIT_DIRTY;
      answer.rsp.data = wb_buffer[k];
      buffer_answers++;
    end else if (l1_state.exists(k)) begin
      if (l1_state[k] == ST_M) begin
        answer.rsp.resp = SRSP_HIT_DIRTY;
        answer.rsp.data = l1_data[k];
      end else answer.rsp.resp = SRSP_HIT_CLEAN;
      if (msg.snp_op == SNP_INVALID) drop(core, line);
      else l1_state[k] = ST_S;
    end
    if (msg.snp_op == SNP_INVALID && !pending.exists(k)) quiet[k] = 1;
    answer.due = cycle + 64'(below(answer_delay_max + 1));
    trace(line, $sformatf("core %0d receives %s slot %0d, answers %s data %h", core,
                          msg.snp_op.name(), msg.snp_slot, answer.rsp.resp.name(),
                          answer.rsp.data[63:0]));
    answer_queue[core].push_back(answer);
  endfunction

  // EVENT VECTOR
  // Counter order with read_hit_sram in bit 15. The stall events are counted on their own.
  logic [15:0] event_vector;

  assign event_vector = {events.read_hit_sram, events.read_hit_mram, events.write_hit_sram,
                         events.write_hit_mram, events.demand_miss, events.write_back,
                         events.mem_write, events.snoop_sent != '0, events.back_invalidation,
                         events.mram_writes != '0, events.migration, events.bypass,
                         events.ecc_corrected != '0, events.ecc_uncorrectable != '0, events.tag_read,
                         events.tag_write};

  // MONITOR
  logic [NUM_CORES-1:0] msg_waiting;
  core_msg_t msg_last[NUM_CORES];
  logic srsp_presented;
  int srsp_core;
  logic bank_ready_last;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      msg_waiting = '0;
      monitor_ready_seen = 0;
      bank_ready_last = 0;
    end else begin
      if (bank_ready_last && !port_if.bank_ready) fail("bank_ready fell outside reset");
      if (port_if.bank_ready && !monitor_ready_seen) begin
        monitor_ready_seen = 1;
        ready_cycle = cycle;
      end
      bank_ready_last = port_if.bank_ready;
      if (!port_if.bank_ready && (port_if.msg_valid != 0 || mem_if.rd_valid || mem_if.wr_valid))
        fail("valid output before bank_ready");

      for (int core = 0; core < NUM_CORES; core++) begin
        if (port_if.req_credit[core]) begin
          credits[core]++;
          if (credits[core] > INPUT_QUEUE_DEPTH)
            fail($sformatf("core %0d holds %0d credits", core, credits[core]));
        end
      end

      for (int core = 0; core < NUM_CORES; core++) begin
        if (msg_waiting[core] && (!port_if.msg_valid[core] || port_if.msg[core] != msg_last[core]))
          fail($sformatf("message to core %0d withdrawn or changed while waiting for msg_ready",
                         core));
        msg_waiting[core] = port_if.msg_valid[core] && !port_if.msg_ready[core];
        msg_last[core] = port_if.msg[core];
        if (port_if.msg_valid[core] && port_if.msg_ready[core]) begin
          messages_to[core]++;
          if (port_if.msg[core].is_snoop) handle_snoop(core, port_if.msg[core]);
          else handle_response(core, port_if.msg[core]);
        end
      end

      if (srsp_presented && port_if.srsp_ready) begin
        void'(answer_queue[srsp_core].pop_front());
        answer_taken_cycle[srsp_core] = cycle;
        srsp_presented = 0;
      end

      for (int bit_index = 0; bit_index < 16; bit_index++)
        if (event_vector[bit_index]) event_count[bit_index]++;
      if (events.array_stall) array_stalls++;
      if (events.place_stall) place_stalls++;
      if (dut.p0.pass.valid) p0_passes++;
      if (place_if.event_valid && place_if.event_ready) place_log.push_back(place_if.event_data);

      if (cycle % 256 == 0) begin
        foreach (outstanding[index]) begin
          longint unsigned start;
          start = outstanding[index].sent != 0 ? outstanding[index].sent : outstanding[index].queued;
          if (cycle - start > 64'(request_timeout)) begin
            $display("state: %0d outstanding, snoop answers waiting %0d %0d %0d %0d, presented %0d (core %0d) srsp_ready %0d, msg_valid %b, credits %0d %0d %0d %0d",
                     outstanding.size(), answer_queue[0].size(), answer_queue[1].size(),
                     answer_queue[2].size(), answer_queue[3].size(), srsp_presented, srsp_core,
                     port_if.srsp_ready, port_if.msg_valid, credits[0], credits[1], credits[2],
                     credits[3]);
            foreach (outstanding[other])
              $display("state: core %0d ID %0d %s line %h sent at %0d", other / MAX_IDS,
                       other % MAX_IDS, outstanding[other].opcode.name(), outstanding[other].op.line,
                       outstanding[other].sent);
          end
          if (cycle - start > 64'(request_timeout))
            fail($sformatf("core %0d ID %0d %s line %h has had no response for %0d cycles",
                           index / MAX_IDS, index % MAX_IDS, outstanding[index].opcode.name(),
                           outstanding[index].op.line, cycle - start));
        end
      end
    end
  end

  // POISONED MEMORY WRITES
  int unsigned poisoned_writes[line_t];

  function automatic int unsigned poisoned_writes_of(input line_t line);
    return poisoned_writes.exists(line) ? poisoned_writes[line] : 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && mem_if.wr_valid && mem_if.wr_ready && mem_if.wr_poison) begin
      if (!poison_expected.exists(mem_if.wr_line))
        fail($sformatf("memory write of line %h carries poison", mem_if.wr_line));
      poisoned_writes[mem_if.wr_line] = poisoned_writes_of(mem_if.wr_line) + 1;
    end
  end

  // DRIVER
  int send_pointer = 0;
  int answer_pointer = 0;

  always @(negedge clk) begin
    port_if.req_valid = 0;
    port_if.req = '0;
    if (!rst_n) begin
      port_if.msg_ready = '0;
      port_if.srsp_valid = 0;
      port_if.srsp = '0;
      place_if.event_ready = 0;
      srsp_presented = 0;
    end else begin
      if (port_if.bank_ready && !ready_seen) begin
        ready_seen = 1;
        foreach (credits[core]) credits[core] = INPUT_QUEUE_DEPTH;
      end
      place_if.event_ready = chance(event_ready_percent);
      for (int core = 0; core < NUM_CORES; core++)
        port_if.msg_ready[core] = chance(msg_ready_percent);

      if (ready_seen) begin
        for (int core = 0; core < NUM_CORES; core++) try_start(core);

        if (chance(send_percent)) begin
          for (int step = 0; step < NUM_CORES; step++) begin
            automatic int core = (send_pointer + step) % NUM_CORES;
            if (send_queue[core].size() != 0 && credits[core] > 0) begin
              automatic bank_req_t req = send_queue[core].pop_front();
              port_if.req_valid = 1;
              port_if.req = req;
              credits[core]--;
              if (!req.prefetch) outstanding[core*MAX_IDS+int'(req.id)].sent = cycle + 1;
              requests_sent++;
              send_pointer = (core + 1) % NUM_CORES;
              break;
            end
          end
        end

        if (!srsp_presented) begin
          for (int step = 0; step < NUM_CORES; step++) begin
            automatic int core = (answer_pointer + step) % NUM_CORES;
            if (answer_queue[core].size() != 0 && !answer_hold[core] &&
                answer_queue[core][0].due <= cycle + 1) begin
              srsp_presented = 1;
              srsp_core = core;
              port_if.srsp = answer_queue[core][0].rsp;
              answer_pointer = (core + 1) % NUM_CORES;
              break;
            end
          end
        end
        port_if.srsp_valid = srsp_presented;
      end
    end
  end

  // TEST HELPERS
  task automatic tick(input int count = 1);
    /*verilator no_inline_task*/
    repeat (count) begin
      @(posedge clk);
      #1;
    end
  endtask

  function automatic op_t new_op(input op_kind_e kind, input line_t line);
    /*verilator no_inline_task*/
    op_t op;
    op.kind = kind;
    op.line = line;
    op.word = below(WORDS_PER_LINE);
    op.value = rng();
    op.amo = AMO_ADD;
    op.size64 = 1;
    op.offset = 0;
    op.operand = rng();
    op.swap = rng();
    op.raw_opcode = 0;
    op.expect_error = 0;
    return op;
  endfunction

  task automatic push(input int core, input op_t op);
    /*verilator no_inline_task*/
    op_queue[core].push_back(op);
    ops_pushed[core]++;
  endtask

  task automatic push_kind(input int core, input op_kind_e kind, input line_t line);
    /*verilator no_inline_task*/
    push(core, new_op(kind, line));
  endtask

  function automatic bit core_idle(input int core);
    if (op_queue[core].size() != 0 || send_queue[core].size() != 0) return 0;
    if (ops_done[core] != ops_pushed[core]) return 0;
    return answer_queue[core].size() == 0;
  endfunction

  task automatic wait_core(input int core);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    while (!core_idle(core)) begin
      if (cycle - start > 64'(request_timeout))
        fail($sformatf("core %0d did not finish its operations", core));
      tick();
    end
  endtask

  task automatic wait_all();
    /*verilator no_inline_task*/
    for (int core = 0; core < NUM_CORES; core++) wait_core(core);
    while (outstanding.size() != 0) tick();
  endtask

  task automatic do_op(input int core, input op_kind_e kind, input line_t line);
    /*verilator no_inline_task*/
    push_kind(core, kind, line);
    wait_core(core);
  endtask

  task automatic evict_all();
    /*verilator no_inline_task*/
    for (int core = 0; core < NUM_CORES; core++) begin
      line_t held[$];
      foreach (l1_state[k]) if (int'(k[CORE_W+LINE_ADDR_W-1-:CORE_W]) == core) held.push_back(k[LINE_ADDR_W-1:0]);
      foreach (held[i]) push_kind(core, OP_EVICT, held[i]);
    end
    wait_all();
  endtask

  function automatic void clear_models();
    /*verilator no_inline_task*/
    l1_state.delete();
    l1_data.delete();
    wb_buffer.delete();
    pending.delete();
    quiet.delete();
    lock_core.delete();
    outstanding.delete();
    foreach (held_count[core]) held_count[core] = 0;
    for (int core = 0; core < NUM_CORES; core++) begin
      messages_to[core] = 0;
      op_queue[core].delete();
      send_queue[core].delete();
      answer_queue[core].delete();
      credits[core] = 0;
      ops_pushed[core] = 0;
      ops_done[core] = 0;
    end
    srsp_presented = 0;
    ready_seen = 0;
  endfunction

  task automatic start_bank();
    /*verilator no_inline_task*/
    rst_n = 0;
    clear_models();
    tick(5);
    rst_n = 1;
    while (!ready_seen) tick();
    tick();
  endtask

  // Every line read back by one core after the traffic, so stale L2 or memory data shows.
  task automatic read_back(input line_t lines[$]);
    /*verilator no_inline_task*/
    foreach (lines[i]) push_kind(i % NUM_CORES, OP_LOAD, lines[i]);
    wait_all();
  endtask

  // RANDOM TRAFFIC
  int unsigned capacity = 6;
  int unsigned atomic_percent = 4;
  int unsigned clean_percent = 4;

  function automatic op_t random_op(input int core, input line_t footprint[$]);
    /*verilator no_inline_task*/
    op_t op;
    line_t line = footprint[below(footprint.size())];
    int unsigned roll = below(100);
    if (held_count[core] >= int'(capacity)) begin
      for (int tries = 0; tries < 8; tries++) begin
        line_t candidate = footprint[below(footprint.size())];
        if (state_of(core, candidate) != ST_I) return new_op(OP_EVICT, candidate);
      end
    end
    if (roll < 40) op = new_op(OP_LOAD, line);
    else if (roll < 74) op = new_op(OP_STORE, line);
    else if (roll < 88) op = new_op(OP_EVICT, line);
    else if (roll < 88 + atomic_percent) begin
      op = new_op(OP_ATOMIC, line);
      op.amo = amo_op_e'(below(10));
      op.size64 = chance(50);
      op.offset = op.size64 ? 8 * below(8) : 4 * below(16);
      if (op.amo == AMO_CAS && chance(50))
        op.operand = line_field(golden_line(line), op.offset, op.size64);
    end else if (roll < 88 + atomic_percent + clean_percent) op = new_op(OP_CLEAN_SHARED, line);
    else if (roll < 88 + atomic_percent + 2 * clean_percent) op = new_op(OP_CLEAN_INVALID, line);
    else op = new_op(OP_LOAD, line);
    return op;
  endfunction

  task automatic random_traffic(input int unsigned operations, input line_t footprint[$],
                                input int unsigned rate);
    /*verilator no_inline_task*/
    int unsigned issued = 0;
    while (issued < operations) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (issued < operations && op_queue[core].size() < 2 && chance(rate)) begin
          push(core, random_op(core, footprint));
          issued++;
        end
      end
      tick();
    end
  endtask

  function automatic void footprint_of(input int unsigned sets[$], input int unsigned tags,
                                       output line_t lines[$]);
    /*verilator no_inline_task*/
    lines.delete();
    foreach (sets[i]) for (int unsigned tag = 1; tag <= tags; tag++)
      lines.push_back(make_line(sets[i], tag * 7 + 3));
  endfunction

  // EVENT WINDOWS
  int unsigned event_mark[16];

  function automatic void mark_events();
    foreach (event_mark[i]) event_mark[i] = event_count[i];
  endfunction

  // event_vector has read_hit_sram in its top bit
  function automatic int unsigned events_since(input int unsigned position);
    return event_count[15-position] - event_mark[15-position];
  endfunction

  localparam int EV_READ_HIT_SRAM = 0;
  localparam int EV_READ_HIT_MRAM = 1;
  localparam int EV_BYPASS = 11;

  function automatic void print_summary(input string name);
    /*verilator no_inline_task*/
    $display("%s: %0d requests, %0d responses, %0d snoops (%0d answered from a write-back buffer)",
             name, requests_sent, responses, snoops, buffer_answers);
    $display("%s: memory reads %0d, memory writes %0d, read hits SRAM %0d MRAM %0d, misses %0d, back-invalidations %0d, migrations %0d, bypasses %0d",
             name, tb_bank_pkg::total_reads, tb_bank_pkg::total_writes, event_count[15],
             event_count[14], event_count[11], event_count[7], event_count[5], event_count[4]);
  endfunction

  // DIRECTED TESTS
  // A test file adds its include here and one line to the case in run_test. Each test, and each
  // task or larger function it calls, carries /*verilator no_inline_task*/, because Verilator
  // otherwise inlines a task at every call and builds every test into one coroutine.
  `include "tb_bank_tests.svh"
  `include "tb_bank_power.svh"
  `include "tb_bank_migrate.svh"
  `include "tb_bank_scrub.svh"
  `include "tb_bank_races.svh"
  `include "tb_bank_copies.svh"
  `include "tb_bank_cover.svh"
  `include "tb_bank_bounds.svh"
  `include "tb_bank_counters.svh"
  `include "tb_bank_poison.svh"
  `include "tb_bank_mramc.svh"
  `include "tb_bank_gaps.svh"
  `include "tb_bank_p5.svh"
  `include "tb_bank_holds.svh"
  `include "tb_bank_clean_poison.svh"
  `include "tb_bank_wake.svh"
  `include "tb_bank_train.svh"
  `include "tb_bank_gate_ops.svh"

  // MAIN
  string test_name;
  int unsigned seed;
  logic [MRAM_WAYS-1:0] mram_mask;

  initial begin
    rst_n = 0;
    // The macro model's injection controls start random under random initialization, so they
    // are cleared before the first clock edge.
    bt_mram_inject_pkg::clear_all();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_seed(seed);
    void'($value$plusargs("msg_ready=%d", msg_ready_percent));
    void'($value$plusargs("capacity=%d", capacity));
    if ($value$plusargs("trace_line=%h", tb_bank_pkg::trace_line)) tb_bank_pkg::trace_on = 1;
    if ($test$plusargs("trace_all")) begin
      tb_bank_pkg::trace_on = 1;
      tb_bank_pkg::trace_all = 1;
    end
    void'($value$plusargs("atomic_percent=%d", atomic_percent));
    gate_on = 1'b0;
    cfg = '0;
    cfg.place_learned = 0;
    cfg.wq_threshold = 5'd12;
    cfg.retry_limit = 3'd3;
    cfg.migrate_threshold = 2'd3;
    cfg.sram_way_mask = '1;
    cfg.mram_way_mask = '1;
    if ($value$plusargs("mram_way_mask=%h", mram_mask))
      foreach (cfg.mram_way_mask[core]) cfg.mram_way_mask[core] = mram_mask;
    foreach (event_count[i]) event_count[i] = 0;
    $display("tb_bank: test %s, seed %0d, SETS %0d, BANK %0d", test_name, seed, SETS, BANK);
    run_test(test_name);
    print_summary(test_name);
    $display("TEST PASSED");
    $finish;
  end

endmodule

module tb_bank_sets64;
  tb_bank #(.SETS(64), .BANK(2)) tb ();
endmodule

module tb_bank_sets1024;
  tb_bank #(.SETS(1024), .BANK(1)) tb ();
endmodule

module tb_bank_gated;
  tb_bank #(.GATED(1)) tb ();
endmodule
