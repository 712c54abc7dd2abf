// Unit testbench of the maintenance sequencer against four bank responders.
/* verilator lint_off BLKSEQ */
module tb_maint #(
    parameter int SETS_PER_BANK = 16
);
  import bt_pkg::*;
  import bt_tb_pkg::*;

  localparam int SetW = $clog2(SETS_PER_BANK);
  localparam int OpsPerBank = SETS_PER_BANK * NUM_WAYS;

  // CLOCK, RESET, DUT
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  maint_cmd_t cmd;
  logic       busy;
  logic       done;

  bt_maint_if #(.SET_W(SetW)) maint_if[NUM_BANKS] ();

  bt_maint #(
      .SETS_PER_BANK(SETS_PER_BANK)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .cmd     (cmd),
      .maint_if(maint_if),
      .busy    (busy),
      .done    (done)
  );

  bt_tb_watchdog #(.MAX_CYCLES(2_000_000)) u_watchdog (.clk(clk));

  // INDEPENDENT BANK HASH
  // Bank bit 0 is the parity of the even address bits from 6 up, bit 1 of the odd ones from 7.
  function automatic int hashed_bank(input logic [ADDR_W-1:0] addr);
    bit low;
    bit high;
    low  = 0;
    high = 0;
    for (int b = OFFSET_W; b < ADDR_W; b += 2) begin
      low ^= addr[b];
      high ^= addr[b+1];
    end
    return {30'd0, high, low};
  endfunction

  // BANK RESPONDERS
  // op_ready and op_done change at the falling edge. op_done comes one to done_delay_max
  // cycles after the offer is taken, at most one pulse per bank and cycle.
  int ready_percent;
  int done_delay_max;
  bit ready_without_valid;
  longint cycle;
  longint due[NUM_BANKS][$];
  logic [NUM_BANKS-1:0] view_valid;
  logic [NUM_BANKS-1:0] view_ready;
  logic [NUM_BANKS-1:0] view_done;
  maint_op_e view_op[NUM_BANKS];
  logic [SetW-1:0] view_set[NUM_BANKS];
  logic [WAY_W-1:0] view_way[NUM_BANKS];
  logic [LINE_ADDR_W-1:0] view_line[NUM_BANKS];
  logic [NUM_BANKS-1:0] drive_ready;
  logic [NUM_BANKS-1:0] drive_done;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign view_valid[bank] = maint_if[bank].op_valid;
    assign view_op[bank] = maint_if[bank].op;
    assign view_set[bank] = maint_if[bank].set;
    assign view_way[bank] = maint_if[bank].way;
    assign view_line[bank] = maint_if[bank].line;
    assign maint_if[bank].op_ready = drive_ready[bank];
    assign maint_if[bank].op_done = drive_done[bank];
    assign view_ready[bank] = drive_ready[bank];
    assign view_done[bank] = drive_done[bank];
  end

  always @(negedge clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bit offer;
      offer = view_valid[bank] || ready_without_valid;
      drive_ready[bank] = rst_n && offer && int'($urandom % 100) < ready_percent;
      drive_done[bank] = 1'b0;
      for (int i = 0; i < due[bank].size(); i++) begin
        if (due[bank][i] <= cycle) begin
          drive_done[bank] = 1'b1;
          due[bank].delete(i);
          break;
        end
      end
    end
  end

  // REFERENCE MODEL AND MONITOR
  // The model follows the accepted command and the handshakes sampled at each rising edge,
  // and predicts busy and done for the cycle after it.
  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic [SetW-1:0]   set;
    logic [WAY_W-1:0]  way;
  } slot_t;

  bit model_busy;
  bit model_finish;  // busy falls and done pulses after this edge
  int expected[slot_t];  // offers still owed per (bank, set, way)
  int offered[slot_t];
  maint_op_e expected_op;
  logic [LINE_ADDR_W-1:0] expected_line;
  int remaining;
  int outstanding[NUM_BANKS];
  int max_outstanding[NUM_BANKS];
  int done_pulses;
  int commands_accepted;
  int parallel_cycles;
  int stray_offers;

  task automatic model_reset();
    model_busy   = 0;
    model_finish = 0;
    expected.delete();
    offered.delete();
    remaining = 0;
    foreach (outstanding[bank]) outstanding[bank] = 0;
    foreach (due[bank]) due[bank].delete();
  endtask

  function automatic void expect_command(input maint_cmd_t command);
    slot_t slot;
    expected.delete();
    offered.delete();
    remaining = 0;
    expected_line = command.addr[ADDR_W-1:OFFSET_W];
    if (command.flush_all) begin
      expected_op = MAINT_CLEAN_INV_SET_WAY;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int set = 0; set < SETS_PER_BANK; set++) begin
          for (int way = 0; way < NUM_WAYS; way++) begin
            slot.bank = BANK_W'(bank);
            slot.set = SetW'(set);
            slot.way = WAY_W'(way);
            expected[slot] = 1;
            remaining++;
          end
        end
      end
      return;
    end
    expected_op = command.op;
    case (command.op)
      MAINT_CLEAN_SET_WAY, MAINT_CLEAN_INV_SET_WAY, MAINT_INVALIDATE_SET_WAY: begin
        slot.bank = command.bank;
        slot.set = command.set[SetW-1:0];
        slot.way = command.way;
        expected[slot] = 1;
        remaining = 1;
      end
      MAINT_CLEAN_ADDR, MAINT_CLEAN_INV_ADDR: begin
        // the set and way of a by-address offer are not looked at
        slot.bank = BANK_W'(hashed_bank(command.addr));
        slot.set = '0;
        slot.way = '0;
        expected[slot] = 1;
        remaining = 1;
      end
      default: ;
    endcase
  endfunction

  function automatic bit by_address(input maint_op_e op);
    return op == MAINT_CLEAN_ADDR || op == MAINT_CLEAN_INV_ADDR;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      model_reset();
    end else begin
      int fires;
      bit idle_all;

      // outputs against the prediction of the last edge
      check(busy == model_busy, $sformatf("cycle %0d: busy %0d, model %0d", cycle, busy, model_busy
            ));
      check(done == model_finish, $sformatf(
            "cycle %0d: done %0d, model %0d", cycle, done, model_finish));
      if (done) done_pulses++;
      model_finish = 0;

      // offers taken at this edge
      fires = 0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        slot_t slot;
        if (view_valid[bank] && !busy) begin
          check(0, $sformatf("cycle %0d: bank %0d offered while idle", cycle, bank));
        end
        if (view_valid[bank] && view_ready[bank]) begin
          fires++;
          slot.bank = BANK_W'(bank);
          slot.set  = by_address(view_op[bank]) ? '0 : view_set[bank];
          slot.way  = by_address(view_op[bank]) ? '0 : view_way[bank];
          check(view_op[bank] == expected_op, $sformatf(
                "cycle %0d: bank %0d op %0d, expected %0d", cycle, bank, view_op[bank], expected_op
                ));
          if (by_address(view_op[bank])) begin
            check(view_line[bank] == expected_line, $sformatf(
                  "cycle %0d: bank %0d line %h, expected %h",
                  cycle,
                  bank,
                  view_line[bank],
                  expected_line
                  ));
          end
          if (!expected.exists(slot)) begin
            stray_offers++;
            check(0, $sformatf(
                  "cycle %0d: unexpected offer to bank %0d set %0d way %0d",
                  cycle,
                  bank,
                  slot.set,
                  slot.way
                  ));
          end else begin
            if (offered.exists(slot)) offered[slot]++;
            else offered[slot] = 1;
            check(offered[slot] <= expected[slot], $sformatf(
                  "cycle %0d: bank %0d set %0d way %0d offered %0d times",
                  cycle,
                  bank,
                  slot.set,
                  slot.way,
                  offered[slot]
                  ));
            remaining--;
          end
          outstanding[bank]++;
          if (outstanding[bank] > max_outstanding[bank]) max_outstanding[bank] = outstanding[bank];
          due[bank].push_back(cycle + 1 + longint'($urandom % done_delay_max));
        end
        if (view_done[bank]) begin
          check(outstanding[bank] > 0, $sformatf(
                "cycle %0d: bank %0d op_done with nothing out", cycle, bank));
          outstanding[bank]--;
        end
      end
      if (fires >= 2) parallel_cycles++;

      // command accepted at this edge, or the end of the running one
      idle_all = 1;
      foreach (outstanding[bank]) if (outstanding[bank] != 0) idle_all = 0;
      if (cmd.start && !model_busy) begin
        model_busy = 1;
        commands_accepted++;
        expect_command(cmd);
      end else if (model_busy && remaining == 0 && idle_all) begin
        model_busy   = 0;
        model_finish = 1;
        foreach (expected[slot]) begin
          check(offered.exists(slot) && offered[slot] == expected[slot], $sformatf(
                "bank %0d set %0d way %0d never offered", slot.bank, slot.set, slot.way));
        end
      end
    end
  end

  // COMMAND DRIVER
  // Fields other than start are random whenever start is low, so that nothing is read from
  // them after the start.
  function automatic maint_cmd_t random_bits();
    logic [95:0] bits;
    bits = {$urandom, $urandom, $urandom};
    return maint_cmd_t'(bits[$bits(maint_cmd_t)-1:0]);
  endfunction

  task automatic tick();
    @(negedge clk);
    cmd = random_bits();
    cmd.start = 1'b0;
  endtask

  task automatic ticks(input int count);
    repeat (count) tick();
  endtask

  task automatic start(input maint_cmd_t command);
    @(negedge clk);
    start_now(command);
  endtask

  // start at the falling edge the caller is at
  task automatic start_now(input maint_cmd_t command);
    cmd = command;
    cmd.start = 1'b1;
    tick();
  endtask

  task automatic wait_idle();
    while (model_busy || busy) tick();
    tick();
  endtask

  function automatic maint_cmd_t random_fields();
    maint_cmd_t command;
    command = random_bits();
    command.flush_all = 1'b0;
    return command;
  endfunction

  function automatic maint_cmd_t set_way_cmd(input maint_op_e op);
    maint_cmd_t command;
    command = random_fields();
    command.op = op;
    return command;
  endfunction

  function automatic maint_cmd_t flush_cmd();
    maint_cmd_t command;
    command = random_fields();
    command.flush_all = 1'b1;
    return command;
  endfunction

  // TESTS
  // Every (bank, set, way) exactly once, the four banks overlapping, several operations of one
  // bank outstanding at once.
  task automatic test_flush(input int percent, input int delay_max);
    int accepted_before;
    ready_percent  = percent;
    done_delay_max = delay_max;
    foreach (max_outstanding[bank]) max_outstanding[bank] = 0;
    parallel_cycles = 0;
    accepted_before = commands_accepted;
    start(flush_cmd());
    wait_idle();
    check(commands_accepted == accepted_before + 1, "flush not accepted");
    check(parallel_cycles > 0, "no cycle in which two banks took a flush operation");
    foreach (max_outstanding[bank]) begin
      check(max_outstanding[bank] > 1, $sformatf(
            "bank %0d never had two flush operations outstanding", bank));
    end
    $display(
        "flush: %0d ops per bank at %0d%% ready, delay up to %0d, %0d parallel cycles, %0d %0d %0d %0d most outstanding",
        OpsPerBank, percent, delay_max, parallel_cycles, max_outstanding[0], max_outstanding[1],
        max_outstanding[2], max_outstanding[3]);
  endtask

  task automatic test_set_way(input int count);
    maint_op_e ops[3] = '{MAINT_CLEAN_SET_WAY, MAINT_CLEAN_INV_SET_WAY, MAINT_INVALIDATE_SET_WAY};
    for (int i = 0; i < count; i++) begin
      ready_percent  = 10 + int'($urandom % 91);
      done_delay_max = 1 + int'($urandom % 20);
      start(set_way_cmd(ops[$urandom%3]));
      wait_idle();
    end
    $display("set/way: %0d operations", count);
  endtask

  // Addresses with one random bit flipped from a base, so that every bank is reached.
  task automatic test_address(input int count);
    int reached[NUM_BANKS];
    maint_cmd_t command;
    foreach (reached[bank]) reached[bank] = 0;
    for (int i = 0; i < count; i++) begin
      ready_percent = 10 + int'($urandom % 91);
      done_delay_max = 1 + int'($urandom % 20);
      command = random_fields();
      command.op = $urandom % 2 == 0 ? MAINT_CLEAN_ADDR : MAINT_CLEAN_INV_ADDR;
      reached[hashed_bank(command.addr)]++;
      start(command);
      wait_idle();
    end
    foreach (reached[bank]) check(reached[bank] > 0, $sformatf("bank %0d never addressed", bank));
    $display("by address: %0d operations, %0d %0d %0d %0d per bank", count, reached[0], reached[1],
             reached[2], reached[3]);
  endtask

  // Operations 5 to 7 reach no bank and finish at once.
  task automatic test_reserved();
    maint_cmd_t command;
    for (int op = 5; op < 8; op++) begin
      command = random_fields();
      command.op = maint_op_e'(op);
      start(command);
      check(busy, $sformatf("reserved op %0d did not raise busy", op));
      tick();
      check(!busy && done, $sformatf("reserved op %0d did not finish in one cycle", op));
      wait_idle();
    end
    $display("reserved: done");
  endtask

  // Starts while busy change nothing, and a start in the cycle of done is taken.
  task automatic test_refuse();
    int accepted_before;
    int done_before;
    int refused;
    refused = 0;
    ready_percent = 60;
    done_delay_max = 12;
    accepted_before = commands_accepted;
    done_before = done_pulses;
    start(flush_cmd());
    for (int i = 0; i < 40; i++) begin
      ticks(int'($urandom % 8));
      if (remaining > 0) begin
        refused++;
        start_now(i % 2 == 0 ? flush_cmd() : set_way_cmd(MAINT_INVALIDATE_SET_WAY));
      end
    end
    check(refused >= 20, $sformatf("only %0d starts while busy", refused));
    while (!done) tick();
    // start in the done cycle
    start_now(set_way_cmd(MAINT_CLEAN_SET_WAY));
    check(busy, "start in the cycle of done was refused");
    wait_idle();
    check(commands_accepted == accepted_before + 2, $sformatf(
          "%0d commands accepted, expected 2", commands_accepted - accepted_before));
    check(done_pulses == done_before + 2, $sformatf(
          "%0d done pulses, expected 2", done_pulses - done_before));
    $display("refuse: done");
  endtask

  task automatic test_random(input int count);
    for (int i = 0; i < count; i++) begin
      maint_cmd_t command;
      int pick;
      ready_percent = 5 + int'($urandom % 96);
      done_delay_max = 1 + int'($urandom % 40);
      ready_without_valid = $urandom % 2 == 1;
      pick = int'($urandom % 10);
      command = random_fields();
      if (pick == 0) command.flush_all = 1'b1;
      start(command);
      while (busy || model_busy) begin
        if ($urandom % 16 == 0) start_now(random_fields());
        else tick();
      end
      ticks(int'($urandom % 3));
    end
    $display("random: %0d commands", count);
  endtask

  // SEQUENCE
  initial begin
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "all";
    cmd = '0;
    drive_ready = '0;
    drive_done = '0;
    ready_percent = 50;
    done_delay_max = 8;
    ready_without_valid = 1;
    cycle = 0;
    done_pulses = 0;
    commands_accepted = 0;
    parallel_cycles = 0;
    stray_offers = 0;
    rst_n = 1'b0;
    ticks(4);
    rst_n = 1'b1;
    ticks(2);

    $display("tb_maint: test %s, %0d sets per bank", name, SETS_PER_BANK);
    case (name)
      "flush": begin
        test_flush(100, 1);
        test_flush(70, 30);
        test_flush(20, 60);
      end
      "set_way": test_set_way(300);
      "address": test_address(300);
      "refuse": begin
        test_refuse();
        test_reserved();
      end
      "random":  test_random(200);
      "all": begin
        test_flush(70, 30);
        test_set_way(100);
        test_address(100);
        test_refuse();
        test_reserved();
        test_random(100);
      end
      default:   check(0, $sformatf("unknown test %s", name));
    endcase
    check(stray_offers == 0, $sformatf("%0d offers nobody asked for", stray_offers));

    // a reset in the middle of a flush leaves nothing behind
    if (name == "random" || name == "all") begin
      start(flush_cmd());
      ticks(50);
      rst_n = 1'b0;
      ticks(2);
      rst_n = 1'b1;
      tick();
      check(!busy && !done && view_valid == '0, "state left over after a reset");
      start(set_way_cmd(MAINT_CLEAN_INV_SET_WAY));
      wait_idle();
      $display("reset in a flush: done");
    end

    report("tb_maint");
    $finish;
  end

endmodule

module tb_maint_sets1024;
  tb_maint #(.SETS_PER_BANK(1024)) tb ();
endmodule
/* verilator lint_on BLKSEQ */
