// Ingress testbench for the stride prefetcher and the request slots, with credit-only bank models.
module tb_prefetch;

  import bt_pkg::*;
  import bt_tb_pkg::*;

  localparam int History = 64;  // cycles of bank-side history kept for the issue checks
  localparam int UpdateDelay = 2;  // trigger accept to the cycle that displaces or fills a stream
  localparam int IdleLimit = 50_000;  // cycles wait_idle waits before it reports a stuck prefetch

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  bt_tb_watchdog #(.MAX_CYCLES(400_000)) u_watchdog (.clk(clk));

  // DUT PORTS
  logic [NUM_CORES-1:0]                core_req_valid;
  logic [NUM_CORES-1:0]                core_req_ready;
  logic [NUM_CORES-1:0][          3:0] core_req_opcode;
  logic [NUM_CORES-1:0][ REQ_ID_W-1:0] core_req_id;
  logic [NUM_CORES-1:0][   ADDR_W-1:0] core_req_addr;
  logic [NUM_CORES-1:0][     PC_W-1:0] core_req_pc;
  logic [NUM_CORES-1:0][          3:0] core_req_amo_op;
  logic [NUM_CORES-1:0]                core_req_amo_size64;
  logic [NUM_CORES-1:0]                core_req_poison;
  logic [NUM_CORES-1:0][   BEAT_W-1:0] core_req_data;
  logic [NUM_CORES-1:0]                core_req_last;
  logic [NUM_CORES-1:0]                core_rsp_valid;
  logic [NUM_CORES-1:0][          1:0] core_rsp_opcode;
  logic [NUM_CORES-1:0][ REQ_ID_W-1:0] core_rsp_id;
  logic [NUM_CORES-1:0][          1:0] core_rsp_grant;
  logic [NUM_CORES-1:0][   BEAT_W-1:0] core_rsp_data;
  logic [NUM_CORES-1:0]                core_rsp_last;
  logic [NUM_CORES-1:0]                core_rsp_poison;
  logic [NUM_CORES-1:0]                core_rsp_error;
  logic [NUM_CORES-1:0]                core_snp_valid;
  logic [NUM_CORES-1:0][          1:0] core_snp_opcode;
  logic [NUM_CORES-1:0][ SNP_ID_W-1:0] core_snp_id;
  logic [NUM_CORES-1:0][   ADDR_W-1:0] core_snp_addr;
  logic [NUM_CORES-1:0]                core_snprsp_ready;
  logic                                prefetch_en;
  logic [NUM_CORES-1:0]                prefetch_issued;
  logic [NUM_CORES-1:0]                prefetch_dropped;
  logic [NUM_BANKS-1:0][NUM_CORES-1:0] req_credit;
  logic [NUM_BANKS-1:0]                bank_ready;

  bt_bank_port_if port_if[NUM_BANKS] ();

  bt_ingress u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .core_req_valid     (core_req_valid),
      .core_req_ready     (core_req_ready),
      .core_req_opcode    (core_req_opcode),
      .core_req_id        (core_req_id),
      .core_req_addr      (core_req_addr),
      .core_req_pc        (core_req_pc),
      .core_req_amo_op    (core_req_amo_op),
      .core_req_amo_size64(core_req_amo_size64),
      .core_req_poison    (core_req_poison),
      .core_req_data      (core_req_data),
      .core_req_last      (core_req_last),
      .core_rsp_valid     (core_rsp_valid),
      .core_rsp_ready     ('1),
      .core_rsp_opcode    (core_rsp_opcode),
      .core_rsp_id        (core_rsp_id),
      .core_rsp_grant     (core_rsp_grant),
      .core_rsp_data      (core_rsp_data),
      .core_rsp_last      (core_rsp_last),
      .core_rsp_poison    (core_rsp_poison),
      .core_rsp_error     (core_rsp_error),
      .core_snp_valid     (core_snp_valid),
      .core_snp_ready     ('1),
      .core_snp_opcode    (core_snp_opcode),
      .core_snp_id        (core_snp_id),
      .core_snp_addr      (core_snp_addr),
      .core_snprsp_valid  ('0),
      .core_snprsp_ready  (core_snprsp_ready),
      .core_snprsp_id     ('0),
      .core_snprsp_resp   ('0),
      .core_snprsp_poison ('0),
      .core_snprsp_data   ('0),
      .core_snprsp_last   ('0),
      .prefetch_en        (prefetch_en),
      .prefetch_issued    (prefetch_issued),
      .prefetch_dropped   (prefetch_dropped),
      .port_if            (port_if)
  );

  // BANK SIDE
  // The banks only take requests and hand back credits. No message ever comes back.
  logic      [NUM_BANKS-1:0] port_req_valid;
  bank_req_t [NUM_BANKS-1:0] port_req;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign port_if[bank].req_credit = req_credit[bank];
    assign port_if[bank].srsp_ready = 1'b1;
    assign port_if[bank].msg_valid  = '0;
    assign port_if[bank].msg        = '0;
    assign port_if[bank].bank_ready = bank_ready[bank];
    assign port_req_valid[bank]     = port_if[bank].req_valid;
    assign port_req[bank]           = port_if[bank].req;
  end

  // REFERENCE MODEL
  // The prefetcher rules of doc/interface.rst "Prefetch", written from the text.
  typedef struct {
    bit     valid;
    int     owner;
    longint last;
    longint stride;
    int     confidence;
  } stream_t;

  typedef struct {
    int     stream;
    longint line;
    int     pc;
    int     bank;
    longint at;      // cycle in which it reaches its stream
  } candidate_t;

  typedef struct {
    bit     valid;
    longint line;
    int     pc;
    int     bank;
  } waiting_t;

  typedef struct {
    int     opcode;
    int     id;
    longint addr;
    int     pc;
    longint accepted;
  } demand_t;

  typedef struct {
    int     opcode;
    longint addr;
    int     pc;
    int     gap;     // idle cycles before the request
  } command_t;

  stream_t streams[NUM_CORES][4];
  candidate_t candidates[NUM_CORES][$];  // asked for, not yet at their stream
  waiting_t waiting[NUM_CORES][4];
  int turn[NUM_CORES];  // first stream the next offer looks at
  demand_t pending[NUM_CORES][NUM_BANKS][$];
  command_t commands[NUM_CORES][$];

  function automatic int spec_bank(input longint addr);
    int bank;
    bank = int'((addr >> 6) & 3);
    for (int bit_index = 8; bit_index < ADDR_W; bit_index += 2) begin
      bank ^= int'((addr >> bit_index) & 3);
    end
    return bank;
  endfunction

  function automatic int spec_stream(input int pc);
    int index;
    index = 0;
    for (int bit_index = 0; bit_index < PC_W; bit_index += 2) index ^= (pc >> bit_index) & 3;
    return index;
  endfunction

  function automatic void model_clear();
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int stream = 0; stream < 4; stream++) begin
        streams[core][stream].valid = 0;
        waiting[core][stream].valid = 0;
      end
      turn[core] = 0;
    end
  endfunction

  // Returns 1, the stream and the target line when the ReadShared asks for a prefetch.
  function automatic bit model_train(input int core, input longint line, input int pc,
                                     output int index, output longint target);
    longint difference;
    index  = spec_stream(pc);
    target = 0;
    if (!streams[core][index].valid || streams[core][index].owner != pc) begin
      streams[core][index] = '{valid: 1, owner: pc, last: line, stride: 0, confidence: 0};
      return 0;
    end
    difference = line - streams[core][index].last;
    if (difference == 0) return 0;
    if (difference == streams[core][index].stride) begin
      streams[core][index].last = line;
      if (streams[core][index].confidence < 3) streams[core][index].confidence++;
    end else if (streams[core][index].confidence >= 2) begin
      streams[core][index].confidence--;
      return 0;
    end else if (difference >= -63 && difference <= 63) begin
      streams[core][index].last = line;
      streams[core][index].stride = difference;
      streams[core][index].confidence = 1;
      return 0;
    end else begin
      streams[core][index].last = line;
      streams[core][index].stride = 0;
      streams[core][index].confidence = 0;
      return 0;
    end
    if (streams[core][index].confidence < 2) return 0;
    target = line + 2 * streams[core][index].stride;
    return (target >> 6) == (line >> 6);
  endfunction

  // TESTBENCH STATE
  longint cycle;
  bit model_enable;
  bit hold_credit[NUM_CORES][NUM_BANKS];
  int return_percent;
  int held[NUM_BANKS][NUM_CORES];  // requests in the bank's input queue
  longint arrivals[NUM_CORES][NUM_BANKS];
  longint returns[NUM_CORES][NUM_BANKS];
  int gap_left[NUM_CORES];
  int next_id[NUM_CORES];

  // per cycle, as the ingress saw it: credits, demand waiting for a bank, enable
  int credit_history[History][NUM_CORES][NUM_BANKS];
  bit demand_history[History][NUM_BANKS];
  bit enable_history[History];
  int prefetch_core_history[History][NUM_BANKS];  // core whose prefetch arrived, else -1

  // results
  int candidates_total[NUM_CORES];
  int issued_total[NUM_CORES];
  int dropped_total[NUM_CORES];
  int demand_total;
  longint arrival_cycle[$];  // of the demand requests marked for the slot test
  longint marked_addr[$];

  function automatic int slot_of(input longint at);
    return int'(at % longint'(History));
  endfunction

  function automatic bit sendable(input longint at, input int core, input int bank);
    int slot;
    slot = slot_of(at);
    return enable_history[slot] && credit_history[slot][core][bank] >= 2 &&
        !demand_history[slot][bank];
  endfunction

  // MONITOR AND DRIVERS
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      core_req_valid <= '0;
      req_credit <= '0;
    end else begin
      int slot;
      int arrived_prefetch_bank[NUM_CORES];
      slot = slot_of(cycle);
      for (int core = 0; core < NUM_CORES; core++) arrived_prefetch_bank[core] = -1;
      for (int bank = 0; bank < NUM_BANKS; bank++) prefetch_core_history[slot][bank] = -1;

      // ARRIVALS AT THE BANKS
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (port_req_valid[bank]) begin
          bank_req_t req;
          int core;
          req  = port_req[bank];
          core = int'(req.core);
          arrivals[core][bank]++;
          held[bank][core]++;
          check(held[bank][core] <= INPUT_QUEUE_DEPTH, $sformatf(
                "bank %0d input queue of core %0d overflows", bank, core));
          if (req.prefetch) begin
            int granted;
            granted = slot_of(cycle - 1);
            check(arrived_prefetch_bank[core] < 0, "two prefetches of one core in a cycle");
            arrived_prefetch_bank[core] = bank;
            prefetch_core_history[slot][bank] = core;
            check(
                req.opcode == REQ_READ_SHARED && req.id == '0 && req.addr[OFFSET_W-1:0] == '0 &&
                  req.poison == 1'b0 && req.data == '0,
                $sformatf("prefetch fields wrong: %p", req));
            check(spec_bank(longint'(req.addr)) == bank, "prefetch at the wrong bank");
            check(enable_history[granted], "prefetch sent while prefetch_en was 0");
            check(credit_history[granted][core][bank] >= 2, $sformatf(
                  "core %0d prefetch sent to bank %0d with %0d credits",
                  core,
                  bank,
                  credit_history[granted][core][bank]
                  ));
            check(!demand_history[granted][bank], $sformatf(
                  "prefetch sent to bank %0d ahead of a waiting demand request", bank));
          end else begin
            demand_t expected;
            demand_total++;
            if (pending[core][bank].size() == 0) begin
              check(0, $sformatf("unexpected demand request at bank %0d: %p", bank, req));
            end else begin
              expected = pending[core][bank].pop_front();
              check(
                  int'(req.opcode) == expected.opcode && int'(req.id) == expected.id &&
                    longint'(req.addr) == expected.addr && int'(req.pc) == expected.pc,
                  $sformatf(
                  "core %0d bank %0d: request %p, expected %p (order or fields)",
                  core,
                  bank,
                  req,
                  expected
                  ));
              foreach (marked_addr[i]) begin
                if (marked_addr[i] == expected.addr) arrival_cycle[i] = cycle;
              end
            end
          end
        end
      end

      // PREFETCH OUTCOMES
      // The pulses of this cycle report the offer and the stream update of the last cycle,
      // which the model replays from the rules.
      for (int core = 0; core < NUM_CORES; core++) begin
        longint previous;
        int offered;
        bit expect_drop;
        bit arriving;
        candidate_t candidate;
        previous = cycle - 1;
        offered  = -1;
        for (int step = 3; step >= 0; step--) begin
          int stream;
          stream = (turn[core] + step) % 4;
          if (waiting[core][stream].valid) offered = stream;
        end
        if (prefetch_issued[core]) begin
          issued_total[core]++;
          if (offered < 0) begin
            check(0, $sformatf("core %0d issue pulse without a waiting prefetch", core));
          end else begin
            waiting_t offer;
            offer = waiting[core][offered];
            check(arrived_prefetch_bank[core] == offer.bank, $sformatf(
                  "core %0d issue pulse without its prefetch at bank %0d", core, offer.bank));
            if (arrived_prefetch_bank[core] >= 0) begin
              bank_req_t req;
              req = port_req[arrived_prefetch_bank[core]];
              check(longint'(req.addr) == offer.line << OFFSET_W && int'(req.pc) == offer.pc,
                    $sformatf(
                    "core %0d prefetch of %0h pc %0h, expected stream %0d line %0h pc %0h",
                    core,
                    req.addr,
                    req.pc,
                    offered,
                    offer.line,
                    offer.pc
                    ));
            end
          end
        end else begin
          check(arrived_prefetch_bank[core] < 0, $sformatf(
                "core %0d prefetch at a bank without an issue pulse", core));
          // an offer that could go and did not must have lost its bank to another core
          if (offered >= 0 && sendable(previous, core, waiting[core][offered].bank)) begin
            int winner;
            winner = prefetch_core_history[slot][waiting[core][offered].bank];
            check(winner >= 0 && winner != core, $sformatf(
                  "core %0d prefetch of line %0h could go to bank %0d in cycle %0d and did not",
                  core,
                  waiting[core][offered].line,
                  waiting[core][offered].bank,
                  previous
                  ));
          end
        end

        arriving = candidates[core].size() != 0 && candidates[core][0].at == previous;
        expect_drop = 0;
        if (arriving) begin
          candidate = candidates[core].pop_front();
          expect_drop = waiting[core][candidate.stream].valid &&
              !(prefetch_issued[core] && offered == candidate.stream);
        end
        if (candidates[core].size() != 0 && candidates[core][0].at < previous) begin
          check(0, $sformatf("model: core %0d candidate missed its cycle", core));
          void'(candidates[core].pop_front());
        end
        if (prefetch_dropped[core]) dropped_total[core]++;
        check(prefetch_dropped[core] == expect_drop, $sformatf(
              "core %0d drop pulse %0d in cycle %0d, the model expects %0d",
              core,
              prefetch_dropped[core],
              cycle,
              expect_drop
              ));

        // stream state after the last cycle
        if (offered >= 0) turn[core] = (offered + 1) % 4;
        if (prefetch_issued[core] && offered >= 0) waiting[core][offered].valid = 0;
        if (arriving) begin
          waiting[core][candidate.stream] = '{1, candidate.line, candidate.pc, candidate.bank};
        end
        if (previous >= 0 && !enable_history[slot_of(previous)]) begin
          for (int stream = 0; stream < 4; stream++) waiting[core][stream].valid = 0;
          turn[core] = 0;
        end
      end

      // CREDITS AND DEMAND AS THE INGRESS SAW THEM IN THIS CYCLE
      enable_history[slot] = model_enable;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        demand_history[slot][bank] = 1'b0;
        for (int core = 0; core < NUM_CORES; core++) begin
          credit_history[slot][core][bank] =
              INPUT_QUEUE_DEPTH - int'(arrivals[core][bank] - returns[core][bank]);
          if (pending[core][bank].size() != 0 && credit_history[slot][core][bank] > 0) begin
            demand_history[slot][bank] = 1'b1;
          end
          if (req_credit[bank][core]) begin
            returns[core][bank]++;
            held[bank][core]--;
          end
        end
      end

      // ACCEPTED REQUESTS
      for (int core = 0; core < NUM_CORES; core++) begin
        if (core_req_valid[core] && core_req_ready[core]) begin
          longint addr;
          int     bank;
          longint target;
          addr = longint'(core_req_addr[core]);
          bank = spec_bank(addr);
          pending[core][bank].push_back('{int'(core_req_opcode[core]), int'(core_req_id[core]),
                                        addr, int'(core_req_pc[core]), cycle});
          if (model_enable && core_req_opcode[core] == REQ_READ_SHARED) begin
            int stream;
            if (model_train(core, addr >> OFFSET_W, int'(core_req_pc[core]), stream, target)) begin
              candidate_t candidate;
              candidate.stream = stream;
              candidate.line   = target;
              candidate.pc     = int'(core_req_pc[core]);
              candidate.bank   = spec_bank(target << OFFSET_W);
              candidate.at     = cycle + longint'(UpdateDelay);
              candidates[core].push_back(candidate);
              candidates_total[core]++;
            end
          end
          void'(commands[core].pop_front());
        end
      end

      // NEXT CYCLE
      cycle <= cycle + 1;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int core = 0; core < NUM_CORES; core++) begin
          req_credit[bank][core] <= held[bank][core] > 0 && !hold_credit[core][bank] &&
              $urandom_range(99) < return_percent;
        end
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        if (core_req_valid[core] && !core_req_ready[core]) begin
          core_req_valid[core] <= 1'b1;
        end else if (commands[core].size() != 0 && gap_left[core] >= commands[core][0].gap) begin
          command_t command;
          command = commands[core][0];
          core_req_valid[core]  <= 1'b1;
          core_req_opcode[core] <= 4'(command.opcode);
          core_req_addr[core]   <= ADDR_W'(command.addr);
          core_req_pc[core]     <= PC_W'(command.pc);
          core_req_id[core]     <= REQ_ID_W'(next_id[core]);
          next_id[core]         <= next_id[core] + 1;
          gap_left[core]        <= 0;
        end else begin
          core_req_valid[core] <= 1'b0;
          gap_left[core] <= gap_left[core] + 1;
        end
      end
    end
  end

  assign prefetch_en = model_enable;

  always_comb begin
    core_req_amo_op     = '0;
    core_req_amo_size64 = '0;
    core_req_poison     = '0;
    core_req_data       = '0;
    core_req_last       = '1;
  end

  // STIMULUS
  function automatic longint line_in_bank(input int bank, input longint near);
    longint line;
    line = near;
    while (spec_bank(line << OFFSET_W) != bank) line++;
    return line;
  endfunction

  function automatic void send(input int core, input req_op_e opcode, input longint line,
                               input int pc, input int gap);
    commands[core].push_back('{int'(opcode), line << OFFSET_W, pc, gap});
  endfunction

  function automatic void stride_stream(input int core, input longint start, input longint stride,
                                        input int count, input int pc, input int gap);
    for (int step = 0; step < count; step++) begin
      send(core, REQ_READ_SHARED, start + step * stride, pc, gap);
    end
  endfunction

  function automatic longint random_line();
    return {$urandom, $urandom} & ((longint'(1) << LINE_ADDR_W) - 1);
  endfunction

  task automatic wait_idle();
    int quiet;
    int waited;
    quiet  = 0;
    waited = 0;
    while (quiet < 12) begin
      bit busy;
      @(posedge clk);
      busy = 0;
      for (int core = 0; core < NUM_CORES; core++) begin
        if (commands[core].size() != 0 || candidates[core].size() != 0 || core_req_valid[core])
          busy = 1;
        for (int stream = 0; stream < 4; stream++) begin
          if (waiting[core][stream].valid) busy = 1;
        end
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (pending[core][bank].size() != 0) busy = 1;
        end
      end
      quiet  = busy ? 0 : quiet + 1;
      waited = busy ? waited + 1 : 0;
      if (waited == IdleLimit) begin
        for (int core = 0; core < NUM_CORES; core++) begin
          $display("core %0d: commands %0d, candidates %0d, waiting %p, valid %0d", core,
                   commands[core].size(), candidates[core].size(), waiting[core],
                   core_req_valid[core]);
        end
        check(0, $sformatf("requests or prefetches still waiting after %0d cycles", IdleLimit));
        break;
      end
    end
  endtask

  task automatic set_enable(input bit enable);
    wait_idle();
    model_enable = enable;
    if (!enable) model_clear();
    repeat (6) @(posedge clk);
  endtask

  function automatic void snapshot(output int issued[NUM_CORES], output int dropped[NUM_CORES],
                                   output int asked[NUM_CORES]);
    issued  = issued_total;
    dropped = dropped_total;
    asked   = candidates_total;
  endfunction

  // PHASES
  task automatic phase_disabled();
    int issued[NUM_CORES], dropped[NUM_CORES], asked[NUM_CORES];
    snapshot(issued, dropped, asked);
    set_enable(0);
    stride_stream(0, 'h1000, 1, 16, 'h123, 2);
    stride_stream(1, 'h2000, -2, 16, 'h456, 2);
    wait_idle();
    for (int core = 0; core < NUM_CORES; core++) begin
      check(
          issued_total[core] == issued[core] && dropped_total[core] == dropped[core] &&
            candidates_total[core] == asked[core],
          "prefetch activity while prefetch_en is 0");
    end
  endtask

  // One stream at a time with idle gaps, so every prefetch the model asks for must be sent.
  task automatic phase_strides();
    int issued[NUM_CORES], dropped[NUM_CORES], asked[NUM_CORES];
    int     stream_asked[NUM_CORES];
    longint strides     [NUM_CORES] = '{1, -3, 5, 63};
    longint starts      [NUM_CORES];
    starts = '{'h40000, 'h5203c, 'h60000, 'h7f000};
    set_enable(1);
    for (int core = 0; core < NUM_CORES; core++) begin
      snapshot(issued, dropped, asked);
      stride_stream(core, starts[core], strides[core], 10, 'h300 + core, 8);
      wait_idle();
      stream_asked[core] = candidates_total[core] - asked[core];
      $display("strides: core %0d stride %0d asked %0d issued %0d dropped %0d", core,
               strides[core], stream_asked[core], issued_total[core] - issued[core],
               dropped_total[core] - dropped[core]);
      check(dropped_total[core] == dropped[core], "prefetch dropped with free banks");
      check(issued_total[core] - issued[core] == candidates_total[core] - asked[core],
            "prefetch count differs from the model");
    end
    // A, A+s, A+2s asks for A+4s and every later step for two strides ahead, so ten requests
    // ask for eight lines unless the target leaves the page (stride 63 always does).
    check(stream_asked[0] == 8, "model: stride 1 stream of ten asks for eight");
    check(stream_asked[3] == 0, "model: stride 63 never stays in the page");
  endtask

  // Core 0 keeps a single credit per bank, so its prefetches wait. The second prefetch of the
  // stream displaces the first, and the survivor goes once the credits come back.
  task automatic phase_credits();
    int issued[NUM_CORES], dropped[NUM_CORES], asked[NUM_CORES];
    set_enable(1);
    for (int bank = 0; bank < NUM_BANKS; bank++) hold_credit[0][bank] = 1;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int count = 0; count < INPUT_QUEUE_DEPTH - 1; count++) begin
        send(0, REQ_EVICT, line_in_bank(bank, 'h90000 + 16 * count + 4 * bank), 'h11, 0);
      end
    end
    while (commands[0].size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    snapshot(issued, dropped, asked);
    stride_stream(0, 'h91000, 1, 4, 'h22, 1);
    while (commands[0].size() != 0) @(posedge clk);
    repeat (12) @(posedge clk);
    check(candidates_total[0] - asked[0] == 2, "model: four steps ask for two prefetches");
    check(issued_total[0] == issued[0], "prefetch sent with one credit left");
    check(dropped_total[0] - dropped[0] == 1, "displaced prefetch not counted as dropped");
    for (int bank = 0; bank < NUM_BANKS; bank++) hold_credit[0][bank] = 0;
    wait_idle();
    check(issued_total[0] - issued[0] == 1, "waiting prefetch not sent after the credits returned");
  endtask

  function automatic int pc_of_stream(input int base, input int stream);
    int pc;
    pc = base;
    while (spec_stream(pc) != stream) pc++;
    return pc;
  endfunction

  // Two streams per core, the two loads of a step back to back and the block idle between
  // steps, as a core walking two arrays. No prefetch may be lost.
  task automatic phase_pairs(input int steps);
    int issued[NUM_CORES], dropped[NUM_CORES], asked[NUM_CORES];
    set_enable(1);
    snapshot(issued, dropped, asked);
    for (int step = 0; step < steps; step++) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        send(core, REQ_READ_SHARED, 'hc0000 + 'h100 * core + 3 + step * (1 + core % 2),
             pc_of_stream('h200 * core + 'h40, 0), 0);
        send(core, REQ_READ_SHARED, 'hc0040 + 'h100 * core + 60 - step * (1 + core / 2),
             pc_of_stream('h200 * core + 'h80, 1), 0);
      end
      wait_idle();
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      $display("pairs: core %0d asked %0d issued %0d dropped %0d", core,
               candidates_total[core] - asked[core], issued_total[core] - issued[core],
               dropped_total[core] - dropped[core]);
      check(candidates_total[core] - asked[core] == 2 * (steps - 2),
            "model: two streams of a core ask for two prefetches per step from the third");
      check(dropped_total[core] == dropped[core], "prefetch dropped in an idle block");
      check(issued_total[core] - issued[core] == candidates_total[core] - asked[core],
            "prefetch count differs from the model");
    end
  endtask

  // An established stream meets one access off its stride and carries on from its last line.
  task automatic phase_odd();
    int issued[NUM_CORES], dropped[NUM_CORES], asked[NUM_CORES];
    longint base;
    set_enable(1);
    snapshot(issued, dropped, asked);
    base = 'hd0002;
    stride_stream(0, base, 2, 6, 'h3a0, 8);
    send(0, REQ_READ_SHARED, base + 40, 'h3a0, 8);
    stride_stream(0, base + 12, 2, 2, 'h3a0, 8);
    wait_idle();
    check(candidates_total[0] - asked[0] == 6,
          "model: six steps, one odd access and two more steps ask for six prefetches");
    check(
        issued_total[0] - issued[0] == 6, $sformatf(
        "stream after one odd access: %0d prefetches sent, 6 expected", issued_total[0] - issued[0]
        ));
    check(dropped_total[0] == dropped[0], "prefetch dropped in an idle block");
  endtask

  // A request that waits for one bank's credit must not hold a later request to another bank.
  task automatic phase_slots();
    longint blocked_line, free_line, behind_line;
    set_enable(0);
    hold_credit[1][2] = 1;
    for (int count = 0; count < INPUT_QUEUE_DEPTH; count++) begin
      send(1, REQ_EVICT, line_in_bank(2, 'ha0000 + 8 * count), 'h5, 0);
    end
    while (commands[1].size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    blocked_line = line_in_bank(2, 'ha1000);
    free_line    = line_in_bank(3, 'ha2000);
    behind_line  = line_in_bank(2, 'ha3000);
    arrival_cycle = '{-1, -1, -1};
    marked_addr = '{blocked_line << OFFSET_W, free_line << OFFSET_W, behind_line << OFFSET_W};
    send(1, REQ_CLEAN_SHARED, blocked_line, 'h5, 0);
    send(1, REQ_CLEAN_SHARED, free_line, 'h5, 0);
    send(1, REQ_CLEAN_SHARED, behind_line, 'h5, 0);
    repeat (30) @(posedge clk);
    check(arrival_cycle[1] >= 0, "request to a free bank held behind one without credit");
    check(arrival_cycle[0] < 0 && arrival_cycle[2] < 0, "request sent without a credit");
    hold_credit[1][2] = 0;
    wait_idle();
    check(arrival_cycle[0] >= 0 && arrival_cycle[2] > arrival_cycle[0],
          "requests to one bank reordered");
    marked_addr = '{};
  endtask

  // Demand traffic from three cores against one core's streams, credits returned slowly.
  task automatic phase_busy(input int requests);
    set_enable(1);
    return_percent = 35;
    for (int step = 0; step < requests; step++) begin
      stride_stream(0, 'hb0000 + 64 * step, longint'(1 + step % 3), 6, 'h40 + step % 5, 0);
      for (int core = 1; core < NUM_CORES; core++) begin
        repeat (6)
        send(core, ($urandom_range(1) != 0) ? REQ_EVICT : REQ_CLEAN_SHARED, random_line(), 'h7, 0);
      end
    end
    wait_idle();
    return_percent = 80;
  endtask

  // Every core mixes streams of several PCs, repeats, jumps and other opcodes.
  task automatic phase_random(input int requests);
    longint base[NUM_CORES][6];
    longint step[NUM_CORES][6];
    req_op_e opcodes[4] = '{REQ_READ_UNIQUE, REQ_EVICT, REQ_CLEAN_SHARED, REQ_CLEAN_UNIQUE};
    set_enable(1);
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int stream = 0; stream < 6; stream++) begin
        base[core][stream] = random_line();
        step[core][stream] = longint'($urandom_range(12)) - 6;
      end
    end
    for (int count = 0; count < requests; count++) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        int stream, pick, gap;
        stream = $urandom_range(5);
        pick   = $urandom_range(99);
        gap    = ($urandom_range(3) == 0) ? $urandom_range(6) : 0;
        if (pick < 60) begin
          base[core][stream] += step[core][stream];
          send(core, REQ_READ_SHARED, base[core][stream], 'h100 * core + 'h31 * stream, gap);
        end else if (pick < 66) begin
          send(core, REQ_READ_SHARED, base[core][stream], 'h100 * core + 'h31 * stream, gap);
        end else if (pick < 72) begin
          base[core][stream] += longint'($urandom_range(400)) - 200;
          step[core][stream] = longint'($urandom_range(70)) - 35;
          send(core, REQ_READ_SHARED, base[core][stream], 'h100 * core + 'h31 * stream, gap);
        end else if (pick < 76) begin
          send(core, REQ_READ_SHARED, base[core][stream], $urandom_range(4095), gap);
        end else begin
          send(core, opcodes[$urandom_range(3)], random_line(), $urandom_range(4095), gap);
        end
      end
    end
    wait_idle();
  endtask

  // A reset of one cycle with the banks still ready in it, as real banks are until the reset
  // edge clears bank_ready. Neither core port may be ready in that cycle.
  task automatic phase_reset();
    wait_idle();
    @(negedge clk);
    rst_n = 1'b0;
    @(posedge clk);
    check(core_req_ready == '0, $sformatf(
          "core_req_ready %b in the first cycle of a reset", core_req_ready));
    check(core_snprsp_ready == '0, $sformatf(
          "core_snprsp_ready %b in the first cycle of a reset", core_snprsp_ready));
    bank_ready = '0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    bank_ready = '1;
    repeat (2) @(posedge clk);
    check(core_req_ready == '1 && core_snprsp_ready == '1, "core ports closed after the reset");
  endtask

  // MAIN
  initial begin
    int seed;
    int requests;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("requests=%d", requests)) requests = 3000;
    void'($urandom(seed));
    model_enable   = 0;
    return_percent = 80;
    foreach (hold_credit[core, bank]) hold_credit[core][bank] = 0;
    foreach (held[bank, core]) held[bank][core] = 0;
    foreach (arrivals[core, bank]) begin
      arrivals[core][bank] = 0;
      returns[core][bank]  = 0;
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      candidates_total[core] = 0;
      issued_total[core] = 0;
      dropped_total[core] = 0;
      gap_left[core] = 0;
      next_id[core] = 0;
    end
    demand_total = 0;
    model_clear();
    bank_ready = '0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    bank_ready = '1;

    phase_disabled();
    phase_strides();
    phase_credits();
    phase_pairs(12);
    phase_odd();
    phase_slots();
    phase_busy(requests / 30);
    phase_random(requests);
    set_enable(0);

    for (int core = 0; core < NUM_CORES; core++) begin
      $display("core %0d: %0d prefetches asked, %0d sent, %0d dropped", core,
               candidates_total[core], issued_total[core], dropped_total[core]);
      check(issued_total[core] + dropped_total[core] == candidates_total[core], $sformatf(
            "core %0d: sent and dropped do not add up to the prefetches asked", core));
    end
    $display("%0d demand requests", demand_total);
    phase_reset();
    report("tb_prefetch");
    $finish;
  end

endmodule
