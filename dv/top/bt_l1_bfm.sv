// Every task and function is kept out of line, and Verilator reports each one that uses a
// module variable as IMPURE. They run only from initial and clocked processes, so the warning
// is waived here.
// verilator lint_off IMPURE
module bt_l1_bfm
  import bt_pkg::*;
  import bt_ref_pkg::*;
#(
    parameter int CORE = 0
) (
    input logic clk,
    input logic rst_n,
    input logic l2_ready,

    output logic                req_valid,
    input  logic                req_ready,
    output logic [         3:0] req_opcode,
    output logic [REQ_ID_W-1:0] req_id,
    output logic [  ADDR_W-1:0] req_addr,
    output logic [    PC_W-1:0] req_pc,
    output logic [         3:0] req_amo_op,
    output logic                req_amo_size64,
    output logic                req_poison,
    output logic [  BEAT_W-1:0] req_data,
    output logic                req_last,

    input  logic                rsp_valid,
    output logic                rsp_ready,
    input  logic [         1:0] rsp_opcode,
    input  logic [REQ_ID_W-1:0] rsp_id,
    input  logic [         1:0] rsp_grant,
    input  logic [  BEAT_W-1:0] rsp_data,
    input  logic                rsp_last,
    input  logic                rsp_poison,
    input  logic                rsp_error,

    input  logic                snp_valid,
    output logic                snp_ready,
    input  logic [         1:0] snp_opcode,
    input  logic [REQ_ID_W-1:0] snp_id,
    input  logic [  ADDR_W-1:0] snp_addr,

    output logic                snprsp_valid,
    input  logic                snprsp_ready,
    output logic [REQ_ID_W-1:0] snprsp_id,
    output logic [         1:0] snprsp_resp,
    output logic                snprsp_poison,
    output logic [  BEAT_W-1:0] snprsp_data,
    output logic                snprsp_last
);

  // KNOBS
  int capacity;
  int max_outstanding;
  int rsp_backpressure;
  int snp_backpressure;
  bit stream_mode;  // make room by evicting the oldest fill instead of a random line
  bit late_snoops;  // answer each snoop after a random delay instead of in the next cycle
  int late_max;  // longest answer delay, cycles
  int late_drop_percent;  // chance that a held snooped line is evicted while its snoop waits
  bit request_noise;  // random values in the request fields that the opcode leaves unused
  bit id_reuse;  // lowest free ID first, so a freed ID is used again at once

  initial begin
    if (!$value$plusargs("L1_LINES=%d", capacity)) capacity = 32;
    if (!$value$plusargs("L1_OUTSTANDING=%d", max_outstanding)) max_outstanding = 8;
    if (!$value$plusargs("BP_RSP=%d", rsp_backpressure)) rsp_backpressure = 0;
    if (!$value$plusargs("BP_SNP=%d", snp_backpressure)) snp_backpressure = 0;
    stream_mode = $test$plusargs("L1_STREAM");
    late_snoops = $test$plusargs("SNP_LATE");
    if (!$value$plusargs("SNP_LATE_MAX=%d", late_max)) late_max = 300;
    if (!$value$plusargs("SNP_LATE_DROP=%d", late_drop_percent)) late_drop_percent = 30;
    request_noise = $test$plusargs("REQ_NOISE");
    id_reuse = $test$plusargs("ID_REUSE");
  end

  // CACHE AND BUFFERS
  mesi_e      state      [line_t];
  line_data_t data       [line_t];
  bit         line_poison[line_t];
  line_data_t wb_buffer  [line_t];
  bit         wb_poison  [line_t];
  bit         busy       [line_t];
  line_t      fill_order [     $];

  typedef struct {
    bit         valid;
    bit         internal;          // eviction chosen by the model, no command behind it
    cmd_t       cmd;
    logic [3:0] opcode;
    line_t      line;
    int         version;
    longint     accept_cycle;
    longint     first_beat_cycle;
  } entry_t;

  entry_t table_q [64];
  int     next_id;
  int     fills;

  typedef struct {
    logic [3:0]        opcode;
    logic [5:0]        id;
    logic [ADDR_W-1:0] addr;
    logic [PC_W-1:0]   pc;
    logic [3:0]        amo_op;
    bit                size64;
    bit                poison;
    line_data_t        data;
    int                beats;
  } request_t;

  request_t send_q    [$];
  int       send_beat;

  typedef struct {
    logic [5:0] id;
    snp_rsp_e   resp;
    bit         poison;
    line_data_t data;
  } reply_t;

  reply_t             reply_q          [$];
  int                 reply_beat;

  // Snoops taken but not answered yet. The answer is worked out when the delay ends, from the
  // state the line has then.
  typedef struct {
    logic [5:0] id;
    snp_op_e    op;
    line_t      line;
    longint     taken_cycle;
    longint     due_cycle;
    bit         drop_tried;
  } waiting_snoop_t;

  waiting_snoop_t     waiting_q        [$];
  longint             late_answers;
  longint             late_drops;
  longint             longest_wait;

  // response assembly
  int                 rsp_beat;
  line_data_t         rsp_line;
  logic       [  1:0] rsp_first_opcode;
  logic       [  5:0] rsp_first_id;
  logic       [  1:0] rsp_first_grant;
  bit                 rsp_any_poison;
  bit                 rsp_first_error;

  // stability of the L2's outputs
  bit                 rsp_stalled;
  logic       [140:0] rsp_held;
  bit                 snp_stalled;
  logic       [ 47:0] snp_held;

  longint             cycle;

  function automatic string where(input line_t line);
    /*verilator no_inline_task*/
    return $sformatf("core %0d cycle %0d line %h", CORE, cycle, line);
  endfunction

  function automatic int count_entries();
    /*verilator no_inline_task*/
    int n;
    n = 0;
    foreach (table_q[i]) if (table_q[i].valid) n++;
    return n;
  endfunction

  function automatic int allocate_id();
    /*verilator no_inline_task*/
    for (int k = 0; k < 64; k++) begin
      int id;
      id = id_reuse ? k : (next_id + k) % 64;
      if (!table_q[id].valid) begin
        next_id = (id + 1) % 64;
        return id;
      end
    end
    return -1;
  endfunction

  // SENDING REQUESTS
  function automatic int send(input cmd_t cmd, input bit internal, input logic [3:0] opcode,
                              input line_t line, input line_data_t payload, input bit poison);
    /*verilator no_inline_task*/
    request_t request;
    int id;
    id = allocate_id();
    table_q[id] = '{
        valid: 1,
        internal: internal,
        cmd: cmd,
        opcode: opcode,
        line: line,
        version: version_of(line),
        accept_cycle: -1,
        first_beat_cycle: -1
    };
    busy[line] = 1;
    outstanding[CORE]++;
    if (opcode == REQ_READ_SHARED || opcode == REQ_READ_UNIQUE) fills++;

    request.opcode = opcode;
    request.id = 6'(id);
    request.addr = (opcode == REQ_ATOMIC || cmd.kind == CMD_RAW) ? cmd.addr : addr_of(line);
    request.pc = cmd.pc;
    request.amo_op = cmd.amo_op;
    request.size64 = cmd.size64;
    request.poison = poison;
    request.data = payload;
    request.beats = (opcode == REQ_WRITE_BACK) ? BEATS_PER_LINE : 1;

    // offset bits, poison, atomic fields and data that the opcode does not use
    if (request_noise) begin
      if (opcode != REQ_ATOMIC && cmd.kind != CMD_RAW) begin
        request.addr[OFFSET_W-1:0] = OFFSET_W'($urandom);
      end
      if (opcode != REQ_WRITE_BACK) request.poison = 1'($urandom);
      if (opcode != REQ_ATOMIC) begin
        request.amo_op = 4'($urandom);
        request.size64 = 1'($urandom);
      end
      if (opcode != REQ_WRITE_BACK && opcode != REQ_ATOMIC) begin
        for (int w = 0; w < LINE_W / 32; w++) request.data[32*w+:32] = $urandom;
      end
    end
    send_q.push_back(request);
    return id;
  endfunction

  function automatic void drop_line(input line_t line);
    /*verilator no_inline_task*/
    state.delete(line);
    data.delete(line);
    line_poison.delete(line);
    set_state(CORE, line, MESI_I);
  endfunction

  // Evict a clean line or write back a dirty one. The dirty copy stays in the write-back buffer
  // until the Ack, because snoops can still hit it.
  function automatic void evict_line(input line_t line, input bit internal, input cmd_t cmd);
    /*verilator no_inline_task*/
    if (state[line] == MESI_M) begin
      wb_buffer[line] = data[line];
      wb_poison[line] = line_poison[line];
      void'(send(cmd, internal, REQ_WRITE_BACK, line, data[line], line_poison[line]));
    end else begin
      void'(send(cmd, internal, REQ_EVICT, line, '0, 0));
    end
    drop_line(line);
  endfunction

  function automatic bit make_room();
    /*verilator no_inline_task*/
    line_t candidates[$];
    cmd_t  none;
    if (state.num() + fills < capacity) return 1;
    none = empty_cmd();
    none.pc = 12'($urandom);
    if (stream_mode) begin
      int i;
      i = 0;
      while (i < fill_order.size()) begin
        line_t oldest;
        oldest = fill_order[i];
        if (!state.exists(oldest)) begin
          fill_order.delete(i);
        end else if (!busy.exists(oldest)) begin
          fill_order.delete(i);
          evict_line(oldest, 1, none);
          return 0;
        end else begin
          i++;
        end
      end
    end
    foreach (state[line]) if (!busy.exists(line)) candidates.push_back(line);
    if (candidates.size() == 0) return 0;
    evict_line(candidates[$urandom_range(candidates.size()-1)], 1, none);
    return 0;
  endfunction

  function automatic void check_copy(input line_t line);
    /*verilator no_inline_task*/
    if (poisoned.exists(line)) return;
    expect_true(
        data[line] == current(line), $sformatf(
        "%s: L1 copy %h differs from the latest value %h", where(line), data[line], current(line)));
  endfunction

  function automatic void do_store(input line_t line, input cmd_t cmd);
    /*verilator no_inline_task*/
    data[line][WORD_W*cmd.word+:WORD_W] = cmd.data;
    state[line] = MESI_M;
    set_state(CORE, line, MESI_M);
    set_value(line, data[line]);
  endfunction

  // Lines whose next data response may carry poison or not, with the data checked either way
  bit either_poison[line_t];

  function automatic void allow_either_poison(input line_t line, input bit allow);
    /*verilator no_inline_task*/
    if (allow) either_poison[line] = 1;
    else either_poison.delete(line);
  endfunction

  // Overwrite a line held in E or M as a full-line store, with the poison bit its WriteBack
  // will carry.
  function automatic void rewrite_line(input line_t line, input line_data_t value,
                                       input bit poison);
    /*verilator no_inline_task*/
    expect_true(state.exists(line) && (state[line] == MESI_E || state[line] == MESI_M),
                $sformatf("%s: full-line store to a line not held in E or M", where(line)));
    data[line] = value;
    line_poison[line] = poison;
    state[line] = MESI_M;
    set_state(CORE, line, MESI_M);
    set_value(line, value);
  endfunction

  // COMMANDS
  // Returns 1 when the head command has been consumed.
  function automatic bit issue(input cmd_t cmd);
    /*verilator no_inline_task*/
    line_t line;
    result_t result;
    int offset;
    line   = line_of_addr(cmd.addr);
    result = empty_result();
    if (busy.exists(line) && cmd.kind != CMD_FLUSH) return 0;

    case (cmd.kind)
      CMD_LOAD: begin
        if (state.exists(line)) begin
          check_copy(line);
          result.hit  = 1;
          result.data = data[line][WORD_W*cmd.word+:WORD_W];
          complete(CORE, cmd.seq, result);
          return 1;
        end
        if (!make_room()) return 0;
        void'(send(cmd, 0, REQ_READ_SHARED, line, '0, 0));
        return 1;
      end

      CMD_STORE: begin
        if (state.exists(line) && (state[line] == MESI_E || state[line] == MESI_M)) begin
          check_copy(line);
          do_store(line, cmd);
          result.hit = 1;
          complete(CORE, cmd.seq, result);
          return 1;
        end
        if (state.exists(line)) begin
          void'(send(cmd, 0, REQ_CLEAN_UNIQUE, line, '0, 0));
          return 1;
        end
        if (!make_room()) return 0;
        void'(send(cmd, 0, REQ_READ_UNIQUE, line, '0, 0));
        return 1;
      end

      CMD_EVICT: begin
        if (!state.exists(line)) begin
          result.hit = 1;
          complete(CORE, cmd.seq, result);
          return 1;
        end
        evict_line(line, 0, cmd);
        return 1;
      end

      CMD_ATOMIC: begin
        line_data_t operands;
        int id;
        operands = '0;
        operands[63:0] = cmd.data;
        operands[127:64] = cmd.swap;
        offset = int'(cmd.addr[OFFSET_W-1:0]);
        id = send(cmd, 0, REQ_ATOMIC, line, operands, 0);
        if (amo_legal(cmd.amo_op, cmd.size64, offset)) begin
          atomic_issue(CORE, id, line, offset, cmd.amo_op, cmd.size64, cmd.data, cmd.swap);
        end
        return 1;
      end

      CMD_CLEAN_SHARED: begin
        void'(send(cmd, 0, REQ_CLEAN_SHARED, line, '0, 0));
        return 1;
      end

      CMD_CLEAN_INVALID: begin
        void'(send(cmd, 0, REQ_CLEAN_INVALID, line, '0, 0));
        return 1;
      end

      CMD_RAW: begin
        void'(send(cmd, 0, cmd.opcode, line, '0, 0));
        return 1;
      end

      CMD_FLUSH: begin
        foreach (state[held]) begin
          if (!busy.exists(held)) begin
            cmd_t none;
            none = empty_cmd();
            none.seq = -1;
            evict_line(held, 1, none);
            return 0;
          end
        end
        if (state.num() != 0 || count_entries() != 0) return 0;
        result.hit = 1;
        complete(CORE, cmd.seq, result);
        return 1;
      end

      default: fail($sformatf("core %0d: unknown command", CORE));
    endcase
    return 0;
  endfunction

  // RESPONSES
  function automatic void expect_data(input line_t line, input line_data_t payload,
                                      input bit poison);
    /*verilator no_inline_task*/
    if (either_poison.exists(line)) begin
      // the test decides on the poison bit from what it saw at the ports
    end else if (read_error_line.exists(line) || poisoned.exists(line)) begin
      expect_true(poison, $sformatf("%s: fill after a read error without poison", where(line)));
      poisoned[line] = 1;
      return;
    end else begin
      expect_true(!poison, $sformatf("%s: unexpected poison on a data response", where(line)));
    end
    if (!resolve(line, payload)) begin
      line_data_t latest;
      latest = current(line);
      for (int w = 0; w < WORDS_PER_LINE; w++) begin
        if (payload[WORD_W*w+:WORD_W] != latest[WORD_W*w+:WORD_W]) begin
          fail($sformatf(
               "%s: data word %0d is %h, the latest write is %h",
               where(
                   line
               ),
               w,
               payload[WORD_W*w+:WORD_W],
               latest[WORD_W*w+:WORD_W]
               ));
        end
      end
    end
    check_count++;
  endfunction

  function automatic void expect_memory(input line_t line, input int from_version);
    /*verilator no_inline_task*/
    if (write_error_line.exists(line) || poisoned.exists(line)) return;
    if (in_history(line, memory_value(line), from_version)) begin
      check_count++;
      return;
    end
    expect_true(resolve(line, memory_value(line)), $sformatf(
                "%s: memory holds %h after the clean, the latest value is %h",
                where(
                    line
                ),
                memory_value(
                    line
                ),
                current(
                    line
                )
                ));
  endfunction

  function automatic void install(input line_t line, input mesi_e new_state,
                                  input line_data_t payload, input bit poison);
    /*verilator no_inline_task*/
    state[line] = new_state;
    data[line] = payload;
    line_poison[line] = poison;
    set_state(CORE, line, new_state);
    if (stream_mode) fill_order.push_back(line);
  endfunction

  function automatic void handle_response(input logic [5:0] id, input rsp_op_e op,
                                          input grant_e grant, input bit error, input bit poison,
                                          input line_data_t payload);
    /*verilator no_inline_task*/
    entry_t  entry;
    line_t   line;
    result_t result;
    string   tag;
    if (!table_q[id].valid)
      fail($sformatf("core %0d cycle %0d: response with unknown id %0d", CORE, cycle, id));
    entry = table_q[id];
    line = entry.line;
    tag = $sformatf("%s id %0d request %0d", where(line), id, entry.opcode);
    result = empty_result();
    result.rsp_op = op;
    result.grant = grant;
    result.error = error;
    result.poison = poison;
    result.latency = int'(entry.first_beat_cycle - entry.accept_cycle);

    case (entry.opcode)
      REQ_READ_SHARED: begin
        expect_true(op == RSP_DATA && !error && (grant == GRANT_S || grant == GRANT_E), $sformatf(
                    "%s: ReadShared answered op %0d grant %0d error %0d", tag, op, grant, error));
        expect_data(line, payload, poison);
        if (grant == GRANT_E) begin
          expect_true(holders(line, CORE) == 0, $sformatf(
                      "%s: ReadShared granted E while %0d other cores hold the line",
                      tag,
                      holders(
                          line, CORE
                      )
                      ));
        end
        install(line, (grant == GRANT_E) ? MESI_E : MESI_S, payload, poison);
        result.data = payload[WORD_W*entry.cmd.word+:WORD_W];
        fills--;
      end

      REQ_READ_UNIQUE: begin
        expect_true(op == RSP_DATA && !error && grant == GRANT_E, $sformatf(
                    "%s: ReadUnique answered op %0d grant %0d error %0d", tag, op, grant, error));
        expect_data(line, payload, poison);
        expect_true(
            holders(line, CORE) == 0, $sformatf(
            "%s: ReadUnique granted while %0d other cores hold the line", tag, holders(line, CORE)
            ));
        install(line, MESI_E, payload, poison);
        do_store(line, entry.cmd);
        fills--;
      end

      REQ_CLEAN_UNIQUE: begin
        expect_true(!error && grant == GRANT_E && (op == RSP_ACK || op == RSP_DATA), $sformatf(
                    "%s: CleanUnique answered op %0d grant %0d error %0d", tag, op, grant, error));
        expect_true(
            holders(line, CORE) == 0, $sformatf(
            "%s: CleanUnique granted while %0d other cores hold the line", tag, holders(line, CORE)
            ));
        if (op == RSP_ACK) begin
          expect_true(state.exists(line), $sformatf(
                      "%s: CleanUnique answered Ack after the copy was invalidated", tag));
          state[line] = MESI_E;
          set_state(CORE, line, MESI_E);
        end else begin
          expect_true(!state.exists(line), $sformatf(
                      "%s: CleanUnique answered with Data while the copy is still held", tag));
          expect_data(line, payload, poison);
          install(line, MESI_E, payload, poison);
        end
        do_store(line, entry.cmd);
      end

      REQ_WRITE_BACK: begin
        expect_true(op == RSP_ACK && !error && grant == GRANT_I, $sformatf(
                    "%s: WriteBack answered op %0d grant %0d error %0d", tag, op, grant, error));
        wb_buffer.delete(line);
        wb_poison.delete(line);
      end

      REQ_EVICT: begin
        expect_true(op == RSP_ACK && !error && grant == GRANT_I, $sformatf(
                    "%s: Evict answered op %0d grant %0d error %0d", tag, op, grant, error));
      end

      REQ_ATOMIC: begin
        int offset;
        offset = int'(entry.cmd.addr[OFFSET_W-1:0]);
        if (amo_legal(entry.cmd.amo_op, entry.cmd.size64, offset)) begin
          expect_true(op == RSP_ATOMIC && !error, $sformatf(
                      "%s: Atomic answered op %0d error %0d", tag, op, error));
          expect_true(entry.cmd.size64 || payload[63:32] == 0, $sformatf(
                      "%s: 32-bit atomic old value %h is not zero-extended", tag, payload[63:0]));
          expect_true(!state.exists(line), $sformatf(
                      "%s: requester still holds the line when its AtomicData arrives", tag));
          atomic_done(CORE, id, payload[63:0]);
          result.data = payload[63:0];
        end else begin
          expect_true(op == RSP_ACK && error, $sformatf(
                      "%s: illegal Atomic answered op %0d error %0d", tag, op, error));
        end
      end

      REQ_CLEAN_SHARED: begin
        expect_true(op == RSP_ACK && !error, $sformatf(
                    "%s: CleanShared answered op %0d error %0d", tag, op, error));
        expect_true(!state.exists(line) || state[line] == MESI_S, $sformatf(
                    "%s: requester holds the line in %s after CleanShared",
                    tag,
                    state.exists(
                        line
                    ) ? state[line].name() : "I"
                    ));
        expect_memory(line, entry.version);
      end

      REQ_CLEAN_INVALID: begin
        expect_true(op == RSP_ACK && !error, $sformatf(
                    "%s: CleanInvalid answered op %0d error %0d", tag, op, error));
        expect_true(!state.exists(line), $sformatf(
                    "%s: requester still holds the line after CleanInvalid", tag));
        expect_memory(line, entry.version);
      end

      default: begin
        expect_true(op == RSP_ACK && error, $sformatf(
                    "%s: reserved opcode answered op %0d error %0d", tag, op, error));
      end
    endcase

    table_q[id].valid = 0;
    busy.delete(line);
    outstanding[CORE]--;
    if (!entry.internal && entry.cmd.seq >= 0) complete(CORE, entry.cmd.seq, result);
  endfunction

  // SNOOPS
  // Heavy tail: most answers come within a few cycles, one in twenty after 64 or more.
  function automatic int late_delay();
    /*verilator no_inline_task*/
    int pick;
    if (!late_snoops) return 0;
    pick = $urandom_range(99);
    if (pick < 35) return 0;
    if (pick < 60) return $urandom_range(1, 4);
    if (pick < 80) return $urandom_range(5, 24);
    if (pick < 95) return $urandom_range(25, 64);
    return $urandom_range(65, (late_max > 65) ? late_max : 65);
  endfunction

  function automatic void take_snoop(input logic [5:0] id, input snp_op_e op,
                                     input logic [ADDR_W-1:0] addr);
    /*verilator no_inline_task*/
    line_t line;
    line = line_of_addr(addr);
    expect_true(addr[OFFSET_W-1:0] == 0 && op <= SNP_CLEAN, $sformatf(
                "%s: malformed snoop op %0d address %h", where(line), op, addr));
    foreach (waiting_q[i]) begin
      expect_true(waiting_q[i].id != id, $sformatf(
                  "%s: snoop id %0d reused while its earlier snoop is unanswered", where(line), id));
    end
    note_snoop(CORE, line);
    outstanding[CORE]++;
    waiting_q.push_back('{id: id, op: op, line: line, taken_cycle: cycle,
                          due_cycle: cycle + late_delay(), drop_tried: 0});
  endfunction

  // While its snoop waits, a held line that no request of this core uses may be dropped: Evict
  // if clean, WriteBack if dirty, so the answer must then come from the write-back buffer or
  // be a miss.
  function automatic void drop_waiting_lines();
    /*verilator no_inline_task*/
    foreach (waiting_q[i]) begin
      line_t line;
      line = waiting_q[i].line;
      if (waiting_q[i].drop_tried || !state.exists(line) || busy.exists(line)) continue;
      if (send_q.size() >= 2 || count_entries() >= 64) continue;
      waiting_q[i].drop_tried = 1;
      if ($urandom_range(99) < late_drop_percent) begin
        cmd_t none;
        none = empty_cmd();
        none.pc = 12'($urandom);
        evict_line(line, 1, none);
        late_drops++;
      end
    end
  endfunction

  // Answers go out in the order their delays end, so a later snoop can be answered first.
  function automatic void answer_due_snoops();
    /*verilator no_inline_task*/
    int i;
    i = 0;
    while (i < waiting_q.size()) begin
      if (waiting_q[i].due_cycle <= cycle) begin
        waiting_snoop_t waiting;
        waiting = waiting_q[i];
        waiting_q.delete(i);
        if (cycle - waiting.taken_cycle > longest_wait) longest_wait = cycle - waiting.taken_cycle;
        if (cycle > waiting.taken_cycle) late_answers++;
        handle_snoop(waiting.id, waiting.op, waiting.line);
      end else begin
        i++;
      end
    end
  endfunction

  function automatic void handle_snoop(input logic [5:0] id, input snp_op_e op,
                                       input line_t line);
    /*verilator no_inline_task*/
    reply_t reply;
    reply = '{id: id, resp: SRSP_MISS, poison: 0, data: '0};

    if (state.exists(line)) begin
      if (state[line] == MESI_M) begin
        check_copy(line);
        reply.resp   = SRSP_HIT_DIRTY;
        reply.data   = data[line];
        reply.poison = line_poison[line];
      end else begin
        reply.resp = SRSP_HIT_CLEAN;
      end
      if (op == SNP_INVALID) begin
        drop_line(line);
      end else begin
        state[line] = MESI_S;
        set_state(CORE, line, MESI_S);
      end
    end else if (wb_buffer.exists(line)) begin
      reply.resp   = SRSP_HIT_DIRTY;
      reply.data   = wb_buffer[line];
      reply.poison = wb_poison[line];
    end
    reply_q.push_back(reply);
  endfunction

  // CYCLE
  always @(posedge clk) begin
    if (!rst_n) begin
      state.delete();
      data.delete();
      line_poison.delete();
      wb_buffer.delete();
      wb_poison.delete();
      busy.delete();
      fill_order.delete();
      foreach (table_q[i]) table_q[i].valid = 0;
      send_q.delete();
      reply_q.delete();
      waiting_q.delete();
      late_answers = 0;
      late_drops = 0;
      longest_wait = 0;
      send_beat = 0;
      reply_beat = 0;
      rsp_beat = 0;
      next_id = 0;
      fills = 0;
      outstanding[CORE] = 0;
      rsp_stalled = 0;
      snp_stalled = 0;
      cycle = 0;
      req_valid <= 0;
      rsp_ready <= 0;
      snp_ready <= 0;
      snprsp_valid <= 0;
    end else begin
      // outputs of the L2 hold while stalled
      if (rsp_stalled) begin
        expect_true(
            rsp_valid && {rsp_opcode, rsp_id, rsp_grant, rsp_data, rsp_last, rsp_poison,
                                  rsp_error} == rsp_held,
            $sformatf("core %0d cycle %0d: response changed while stalled", CORE, cycle));
      end
      rsp_stalled = rsp_valid && !rsp_ready;
      rsp_held = {rsp_opcode, rsp_id, rsp_grant, rsp_data, rsp_last, rsp_poison, rsp_error};
      if (snp_stalled) begin
        expect_true(snp_valid && {snp_opcode, snp_id, snp_addr} == snp_held, $sformatf(
                    "core %0d cycle %0d: snoop changed while stalled", CORE, cycle));
      end
      snp_stalled = snp_valid && !snp_ready;
      snp_held = {snp_opcode, snp_id, snp_addr};

      // response beat
      if (rsp_valid && rsp_beat == 0 && table_q[rsp_id].valid &&
          table_q[rsp_id].first_beat_cycle < 0) begin
        table_q[rsp_id].first_beat_cycle = cycle;
      end
      if (rsp_valid && rsp_ready) begin
        int beats;
        if (rsp_beat == 0) begin
          rsp_first_opcode = rsp_opcode;
          rsp_first_id = rsp_id;
          rsp_first_grant = rsp_grant;
          rsp_first_error = rsp_error;
          rsp_any_poison = 0;
        end else begin
          expect_true(
              rsp_opcode == rsp_first_opcode && rsp_id == rsp_first_id, $sformatf(
              "core %0d cycle %0d: response beats of id %0d interleaved", CORE, cycle, rsp_first_id
              ));
        end
        rsp_line[BEAT_W*rsp_beat+:BEAT_W] = rsp_data;
        rsp_any_poison |= rsp_poison;
        beats = (rsp_first_opcode == RSP_DATA) ? BEATS_PER_LINE : 1;
        expect_true(rsp_first_opcode != 2'd3 && rsp_last == (rsp_beat == beats - 1), $sformatf(
                    "core %0d cycle %0d: response id %0d opcode %0d beat %0d last %0d",
                    CORE,
                    cycle,
                    rsp_first_id,
                    rsp_first_opcode,
                    rsp_beat,
                    rsp_last
                    ));
        if (rsp_beat == beats - 1) begin
          handle_response(rsp_first_id, rsp_op_e'(rsp_first_opcode), grant_e'(rsp_first_grant),
                          rsp_first_error, rsp_any_poison, rsp_line);
          rsp_beat = 0;
        end else begin
          rsp_beat++;
        end
      end

      // snoop, after any response of the same cycle
      if (snp_valid && snp_ready) take_snoop(snp_id, snp_op_e'(snp_opcode), snp_addr);
      answer_due_snoops();

      // request beat accepted
      if (req_valid && req_ready) begin
        send_beat++;
        if (send_beat == send_q[0].beats) begin
          table_q[send_q[0].id].accept_cycle = cycle;
          void'(send_q.pop_front());
          send_beat = 0;
        end
      end

      // snoop response beat accepted
      if (snprsp_valid && snprsp_ready) begin
        reply_beat++;
        if (reply_beat == ((reply_q[0].resp == SRSP_HIT_DIRTY) ? BEATS_PER_LINE : 1)) begin
          void'(reply_q.pop_front());
          reply_beat = 0;
          outstanding[CORE]--;
        end
      end

      // next command
      if (cmd_q[CORE].size() > 0 && send_q.size() < 2 && count_entries() < max_outstanding &&
          (l2_ready || eager_after_reset[CORE])) begin
        if (issue(cmd_q[CORE][0])) void'(cmd_q[CORE].pop_front());
      end
      if (late_snoops) drop_waiting_lines();

      // drive
      if (send_q.size() > 0) begin
        req_valid <= 1;
        req_opcode <= send_q[0].opcode;
        req_id <= send_q[0].id;
        req_addr <= send_q[0].addr;
        req_pc <= send_q[0].pc;
        req_amo_op <= send_q[0].amo_op;
        req_amo_size64 <= send_q[0].size64;
        req_poison <= send_q[0].poison;
        req_data <= send_q[0].data[BEAT_W*send_beat+:BEAT_W];
        req_last <= (send_beat == send_q[0].beats - 1);
      end else begin
        req_valid <= 0;
        req_last  <= 0;
      end

      if (reply_q.size() > 0) begin
        snprsp_valid <= 1;
        snprsp_id <= reply_q[0].id;
        snprsp_resp <= reply_q[0].resp;
        snprsp_poison <= reply_q[0].poison;
        snprsp_data <= reply_q[0].data[BEAT_W*reply_beat+:BEAT_W];
        snprsp_last <= (reply_q[0].resp != SRSP_HIT_DIRTY) || (reply_beat == BEATS_PER_LINE - 1);
      end else begin
        snprsp_valid <= 0;
        snprsp_last  <= 0;
      end

      rsp_ready <= ($urandom_range(99) >= rsp_backpressure);
      snp_ready <= !snoop_hold[CORE] && ($urandom_range(99) >= snp_backpressure);
      cycle++;
    end
  end

  final begin
    if (late_snoops) begin
      $display("core %0d: %0d snoops answered late, longest wait %0d cycles, %0d snooped lines dropped while their snoop waited",
               CORE, late_answers, longest_wait, late_drops);
    end
  end

endmodule
