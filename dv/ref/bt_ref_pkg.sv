package bt_ref_pkg;

  import bt_pkg::*;

  typedef logic [LINE_ADDR_W-1:0] line_t;
  typedef logic [LINE_W-1:0] line_data_t;

  // TEST STATE
  string test_name = "";
  int unsigned check_count = 0;
  int unsigned sets_per_bank = DEFAULT_SETS_PER_BANK;

  function automatic void fail(input string message);
    $fatal(1, "%s: %s", test_name, message);
  endfunction

  function automatic void expect_true(input bit condition, input string message);
    check_count++;
    if (!condition) fail(message);
  endfunction

  // ADDRESS MAP
  function automatic logic [ADDR_W-1:0] addr_of(input line_t line);
    return {line, 6'b0};
  endfunction

  function automatic line_t line_of_addr(input logic [ADDR_W-1:0] addr);
    return addr[ADDR_W-1:OFFSET_W];
  endfunction

  function automatic int bank_of_line(input line_t line);
    return int'(bank_of(addr_of(line)));
  endfunction

  function automatic int set_of_line(input line_t line);
    logic [ADDR_W-1:0] addr;
    addr = addr_of(line);
    return int'(addr[SET_LSB+:16]) & (sets_per_bank - 1);
  endfunction

  function automatic int sf_set_of_line(input line_t line);
    return set_of_line(line) & (sets_per_bank / SF_SETS_DIVISOR - 1);
  endfunction

  // Build a line address from a set, a tag and the wanted bank.
  function automatic line_t make_line(input int bank, input int set, input longint tag);
    logic [ADDR_W-1:0] addr;
    int s;
    s = $clog2(sets_per_bank);
    addr = '0;
    addr[ADDR_W-1:SET_LSB] = (ADDR_W - SET_LSB)'((longint'(tag) << s) | longint'(set));
    addr[OFFSET_W+:BANK_W] = BANK_W'(bank) ^ bank_fold(addr[ADDR_W-1:SET_LSB]);
    return line_of_addr(addr);
  endfunction

  // MEMORY CONTENTS AFTER POWER-UP
  // Both functions stay out of line because the L1 models call them from many places, and the
  // simulator build would otherwise copy their bodies into every call.
  function automatic logic [63:0] mix64(input logic [63:0] x);
    /* verilator no_inline_task */
    logic [63:0] z;
    z = x + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic line_data_t mem_init(input line_t line);
    /* verilator no_inline_task */
    line_data_t data;
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      data[WORD_W*w+:WORD_W] = mix64({27'b0, line, 3'(w)});
    end
    return data;
  endfunction

  // MEMORY IMAGE, fed by the memory model on every completed write
  line_data_t memory_image[line_t];
  bit memory_poison[line_t];

  function automatic line_data_t memory_value(input line_t line);
    if (memory_image.exists(line)) return memory_image[line];
    return mem_init(line);
  endfunction

  function automatic void note_memory_write(input line_t line, input line_data_t data,
                                            input bit poison);
    memory_image[line]  = data;
    memory_poison[line] = poison;
  endfunction

  // LATEST VALUE OF EVERY LINE
  line_data_t value[line_t];
  line_data_t history[line_t][$];
  bit touched[line_t];
  bit poisoned[line_t];  // data unknown after an injected read error

  function automatic line_data_t current(input line_t line);
    if (!value.exists(line)) begin
      value[line] = memory_value(line);
      history[line].push_back(value[line]);
    end
    return value[line];
  endfunction

  function automatic int version_of(input line_t line);
    void'(current(line));
    return history[line].size() - 1;
  endfunction

  function automatic void set_value(input line_t line, input line_data_t data);
    void'(current(line));
    if (data != value[line]) begin
      value[line] = data;
      history[line].push_back(data);
    end
    touched[line] = 1;
  endfunction

  function automatic bit in_history(input line_t line, input line_data_t data,
                                    input int from_version);
    void'(current(line));
    for (int v = from_version; v < history[line].size(); v++) begin
      if (history[line][v] == data) return 1;
    end
    return 0;
  endfunction

  // ATOMICS
  function automatic logic [63:0] amo_extract(input line_data_t data, input int offset,
                                              input bit size64);
    logic [63:0] word;
    word = data[8*offset+:64];
    return size64 ? word : {32'b0, word[31:0]};
  endfunction

  function automatic line_data_t amo_insert(input line_data_t data, input int offset,
                                            input bit size64, input logic [63:0] word);
    line_data_t result;
    result = data;
    if (size64) result[8*offset+:64] = word;
    else result[8*offset+:32] = word[31:0];
    return result;
  endfunction

  function automatic logic [63:0] amo_compute(input logic [3:0] op, input bit size64,
                                              input logic [63:0] old, input logic [63:0] operand,
                                              input logic [63:0] swap);
    logic [63:0] a, b, result;
    logic signed [63:0] sa, sb;
    a  = size64 ? old : {32'b0, old[31:0]};
    b  = size64 ? operand : {32'b0, operand[31:0]};
    sa = size64 ? $signed(a) : 64'($signed(a[31:0]));
    sb = size64 ? $signed(b) : 64'($signed(b[31:0]));
    case (op)
      AMO_SWAP: result = b;
      AMO_ADD:  result = a + b;
      AMO_AND:  result = a & b;
      AMO_OR:   result = a | b;
      AMO_XOR:  result = a ^ b;
      AMO_SMIN: result = (sa < sb) ? a : b;
      AMO_SMAX: result = (sa > sb) ? a : b;
      AMO_UMIN: result = (a < b) ? a : b;
      AMO_UMAX: result = (a > b) ? a : b;
      AMO_CAS:  result = (a == b) ? (size64 ? swap : {32'b0, swap[31:0]}) : a;
      default:  result = a;
    endcase
    return size64 ? result : {32'b0, result[31:0]};
  endfunction

  function automatic bit amo_legal(input logic [3:0] op, input bit size64, input int offset);
    if (op > AMO_CAS) return 0;
    return size64 ? (offset % 8 == 0) : (offset % 4 == 0);
  endfunction

  typedef struct {
    int          core;
    int          id;
    line_t       line;
    int          offset;
    logic [3:0]  op;
    bit          size64;
    logic [63:0] operand;
    logic [63:0] swap;
    int          issue_version;
    bit          performed;
    logic [63:0] old;
  } atomic_t;

  atomic_t atomics[$];

  function automatic line_data_t amo_apply(input atomic_t a, input line_data_t data);
    logic [63:0] old;
    old = amo_extract(data, a.offset, a.size64);
    return amo_insert(
        data, a.offset, a.size64, amo_compute(a.op, a.size64, old, a.operand, a.swap)
    );
  endfunction

  function automatic void atomic_issue(input int core, input int id, input line_t line,
                                       input int offset, input logic [3:0] op, input bit size64,
                                       input logic [63:0] operand, input logic [63:0] swap);
    atomic_t a;
    a.core = core;
    a.id = id;
    a.line = line;
    a.offset = offset;
    a.op = op;
    a.size64 = size64;
    a.operand = operand;
    a.swap = swap;
    a.issue_version = version_of(line);
    a.performed = 0;
    a.old = '0;
    atomics.push_back(a);
  endfunction

  // Search the unperformed atomics of a line for an order that turns the current value into the
  // observed one. Depth is small because a core has at most one request per line.
  function automatic bit search_order(input line_t line, input line_data_t start,
                                      input line_data_t target, input int depth, input int skip,
                                      ref int order[$]);
    if (start == target && order.size() > 0) return 1;
    if (depth == 0) return 0;
    for (int i = 0; i < atomics.size(); i++) begin
      bit used;
      used = 0;
      foreach (order[k]) if (order[k] == i) used = 1;
      if (used || i == skip || atomics[i].performed || atomics[i].line != line) continue;
      order.push_back(i);
      if (search_order(line, amo_apply(atomics[i], start), target, depth - 1, skip, order)) begin
        return 1;
      end
      void'(order.pop_back());
    end
    return 0;
  endfunction

  function automatic bit search_old(input atomic_t a, input line_data_t start,
                                    input logic [63:0] old, input int depth, input int skip,
                                    ref int order[$]);
    if (order.size() > 0 && amo_extract(start, a.offset, a.size64) == old) return 1;
    if (depth == 0) return 0;
    for (int i = 0; i < atomics.size(); i++) begin
      bit used;
      used = 0;
      foreach (order[k]) if (order[k] == i) used = 1;
      if (used || i == skip || atomics[i].performed || atomics[i].line != a.line) continue;
      order.push_back(i);
      if (search_old(a, amo_apply(atomics[i], start), old, depth - 1, skip, order)) return 1;
      void'(order.pop_back());
    end
    return 0;
  endfunction

  function automatic void perform_order(input line_t line, input int order[$]);
    foreach (order[k]) begin
      atomics[order[k]].old =
          amo_extract(current(line), atomics[order[k]].offset, atomics[order[k]].size64);
      atomics[order[k]].performed = 1;
      set_value(line, amo_apply(atomics[order[k]], current(line)));
    end
  endfunction

  // An observation of the line (data to a core, or memory) must match the latest value. Atomics
  // are performed inside the L2 at a point the ports do not show, so an observed value may also
  // be the latest value with some pending atomics applied, which are then taken as performed.
  function automatic bit resolve(input line_t line, input line_data_t observed);
    int order[$];
    if (current(line) == observed) return 1;
    if (search_order(line, current(line), observed, 4, -1, order)) begin
      perform_order(line, order);
      return 1;
    end
    return 0;
  endfunction

  function automatic void atomic_done(input int core, input int id, input logic [63:0] old);
    int index;
    atomic_t a;
    index = -1;
    foreach (atomics[i]) if (atomics[i].core == core && atomics[i].id == id) index = i;
    if (index < 0) fail($sformatf("core %0d AtomicData id %0d with no atomic pending", core, id));
    a = atomics[index];

    if (a.performed) begin
      expect_true(old == a.old, $sformatf(
                  "core %0d atomic line %h: old value %h, reference %h", core, a.line, old, a.old));
    end else if (amo_extract(current(a.line), a.offset, a.size64) == old) begin
      set_value(a.line, amo_apply(a, current(a.line)));
      check_count++;
    end else begin
      bit found;
      int order [$];
      found = 0;

      // an atomic that left the value unchanged may have been performed at any earlier version
      for (int v = a.issue_version; v < history[a.line].size() && !found; v++) begin
        logic [63:0] then_old;
        then_old = amo_extract(history[a.line][v], a.offset, a.size64);
        if (then_old == old && amo_apply(a, history[a.line][v]) == history[a.line][v]) found = 1;
      end

      // or other atomics were performed before it
      if (!found && search_old(a, current(a.line), old, 3, index, order)) begin
        found = 1;
        perform_order(a.line, order);
        set_value(a.line, amo_apply(a, current(a.line)));
      end
      expect_true(found, $sformatf(
                  "core %0d atomic line %h offset %0d: old value %h, reference %h",
                  core,
                  a.line,
                  a.offset,
                  old,
                  amo_extract(
                      current(a.line), a.offset, a.size64
                  )
                  ));
    end
    atomics.delete(index);
  endfunction

  // L1 STATES, mirrored from the L1 models on every change
  mesi_e l1_state[NUM_CORES][line_t];
  int unsigned snoop_count[NUM_CORES][line_t];
  int unsigned snoop_total[NUM_CORES] = '{default: 0};

  function automatic mesi_e state_of(input int core, input line_t line);
    if (l1_state[core].exists(line)) return l1_state[core][line];
    return MESI_I;
  endfunction

  function automatic int holders(input line_t line, input int except_core);
    int count;
    count = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (c != except_core && state_of(c, line) != MESI_I) count++;
    end
    return count;
  endfunction

  // single writer or many readers, checked on every state change
  function automatic void set_state(input int core, input line_t line, input mesi_e state);
    if (state == MESI_I) l1_state[core].delete(line);
    else l1_state[core][line] = state;
    for (int c = 0; c < NUM_CORES; c++) begin
      mesi_e s;
      s = state_of(c, line);
      if (s == MESI_E || s == MESI_M) begin
        expect_true(holders(line, c) == 0, $sformatf(
                    "line %h: core %0d holds it in %s while %0d other cores hold it",
                    line,
                    c,
                    s.name(),
                    holders(
                        line, c
                    )
                    ));
      end
    end
  endfunction

  function automatic void note_snoop(input int core, input line_t line);
    if (!snoop_count[core].exists(line)) snoop_count[core][line] = 0;
    snoop_count[core][line]++;
    snoop_total[core]++;
  endfunction

  function automatic int unsigned snoops_of(input int core, input line_t line);
    return snoop_count[core].exists(line) ? snoop_count[core][line] : 0;
  endfunction

  // errors injected into the memory model
  bit read_error_line[line_t];
  bit write_error_line[line_t];

  // RESET
  // The L2 and the L1s lose their contents, so the next read of every line returns memory's
  // data. Memory keeps every write that completed before the reset.
  function automatic void reset_all();
    value.delete();
    history.delete();
    touched.delete();
    poisoned.delete();
    atomics.delete();
    for (int c = 0; c < NUM_CORES; c++) begin
      l1_state[c].delete();
      snoop_count[c].delete();
    end
  endfunction

  // POWER-DOWN ANSWERS
  typedef enum int {
    PWR_NONE,
    PWR_ACCEPT,
    PWR_DENY
  } pwr_outcome_e;

  // COMMANDS TO THE L1 MODELS
  typedef enum {
    CMD_LOAD,
    CMD_STORE,
    CMD_EVICT,
    CMD_ATOMIC,
    CMD_CLEAN_SHARED,
    CMD_CLEAN_INVALID,
    CMD_RAW,
    CMD_FLUSH
  } cmd_kind_e;

  typedef struct {
    cmd_kind_e         kind;
    logic [ADDR_W-1:0] addr;
    int                word;
    logic [63:0]       data;
    logic [63:0]       swap;
    logic [3:0]        amo_op;
    bit                size64;
    logic [PC_W-1:0]   pc;
    logic [3:0]        opcode;  // CMD_RAW only
    int                seq;
  } cmd_t;

  typedef struct {
    bit          done;
    bit          hit;
    logic [63:0] data;
    rsp_op_e     rsp_op;
    grant_e      grant;
    bit          error;
    bit          poison;
    int          latency;
  } result_t;

  function automatic cmd_t empty_cmd();
    cmd_t cmd;
    cmd.kind = CMD_LOAD;
    cmd.addr = '0;
    cmd.word = 0;
    cmd.data = '0;
    cmd.swap = '0;
    cmd.amo_op = '0;
    cmd.size64 = 0;
    cmd.pc = '0;
    cmd.opcode = '0;
    cmd.seq = -1;
    return cmd;
  endfunction

  function automatic result_t empty_result();
    result_t result;
    result.done = 0;
    result.hit = 0;
    result.data = '0;
    result.rsp_op = RSP_DATA;
    result.grant = GRANT_I;
    result.error = 0;
    result.poison = 0;
    result.latency = -1;
    return result;
  endfunction

  cmd_t cmd_q[NUM_CORES][$];
  result_t results[NUM_CORES][int];
  int next_seq[NUM_CORES] = '{default: 0};
  int outstanding[NUM_CORES] = '{default: 0};
  bit snoop_hold[NUM_CORES] = '{default: 0};
  bit eager_after_reset[NUM_CORES] = '{default: 0};

  function automatic int push_cmd(input int core, input cmd_t cmd);
    cmd.seq = next_seq[core]++;
    results[core][cmd.seq] = empty_result();
    cmd_q[core].push_back(cmd);
    return cmd.seq;
  endfunction

  function automatic void complete(input int core, input int seq, input result_t result);
    result.done = 1;
    results[core][seq] = result;
  endfunction

  function automatic bit idle(input int core);
    return cmd_q[core].size() == 0 && outstanding[core] == 0;
  endfunction

  function automatic bit all_idle();
    for (int c = 0; c < NUM_CORES; c++) if (!idle(c)) return 0;
    return 1;
  endfunction

  // PREDICTOR ARITHMETIC
  typedef enum int {
    CLASS_READ_ONLY,
    CLASS_WRITE_ONLY,
    CLASS_READ_WRITE
  } access_class_e;

  function automatic logic [ENERGY_SUM_W-1:0] energy_add(input logic [ENERGY_SUM_W-1:0] sum,
                                                         input int unsigned amount);
    longint unsigned total;
    total = longint'(sum) + longint'(amount);
    return (total >= (1 << ENERGY_SUM_W)) ? '1 : ENERGY_SUM_W'(total);
  endfunction

  // ratio * E_sram > E_mram, with the ratio in shifts
  function automatic bit ratio_favours_mram(input access_class_e access_class,
                                            input logic [ENERGY_SUM_W-1:0] e_sram,
                                            input logic [ENERGY_SUM_W-1:0] e_mram);
    longint scaled;
    case (access_class)
      CLASS_READ_ONLY:  scaled = longint'(e_sram) + (e_sram >> 5) + (e_sram >> 6);
      CLASS_WRITE_ONLY: scaled = longint'(e_sram) - (e_sram >> 5) - (e_sram >> 6);
      default:          scaled = longint'(e_sram);
    endcase
    return scaled > longint'(e_mram);
  endfunction

  // Log weights are kept as integers here and clipped at -255, as written in the specification.
  function automatic void log_weight_update(ref int sram_weight, ref int mram_weight,
                                            input bit to_mram, input int increment);
    int larger;
    if (to_mram) mram_weight += increment;
    else sram_weight += increment;
    larger = (sram_weight > mram_weight) ? sram_weight : mram_weight;
    sram_weight -= larger;
    mram_weight -= larger;
    if (sram_weight < -255) sram_weight = -255;
    if (mram_weight < -255) mram_weight = -255;
  endfunction

endpackage
