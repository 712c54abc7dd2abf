// REQUESTS WAITING ON A MIGRATION'S WAY
// Core 3 may fill only SRAM way 1 (WAY_MASK 0x0E790002). Core 0 may fill only SRAM way 1 and
// MRAM way 5, so its WriteBack of a line it read into MRAM way 5 is a write hit there and, at
// MIGRATE_THRESHOLD 1, swaps that line with the line in SRAM way 1. While the swap runs, core 3
// presents a request that must allocate in SRAM: a WriteBack of a line the L2 does not hold, or
// a ReadUnique miss. It can only wait for way 1, and nothing but the end of the swap frees it,
// because no other request goes to the bank until the answer is due.
localparam logic [ADDR_W-1:0] REPLAY_FIRST_ADDR = 40'h00_0ed0_8040;
localparam logic [31:0] REPLAY_CORE3_MASK = 32'h0E79_0002;
localparam logic [31:0] REPLAY_CORE0_MASK = 32'h0002_0002;  // SRAM way 1, MRAM way 5
localparam int REPLAY_DELAYS = 8;
localparam int REPLAY_READ_GAP = 8;  // cycles from the request's acceptance to the other read

int replay_delay[REPLAY_DELAYS] = '{0, 3, 6, 10, 15, 20, 30, 45};
int replay_overlaps = 0;
int replay_late = 0;

// The swap takes a few tens of cycles with the write queue far below WQ_THRESHOLD. The request
// then evicts the dirty line the swap left in way 1 and, for a ReadUnique, reads memory, so two
// memory transfers and a few passes follow. Eight memory latencies plus 500 cycles is several
// times that and still far below the wait of an unrelated miss.
function automatic int replay_bound();
  /*verilator no_inline_task*/
  return 500 + 8 * u_mem.latency;
endfunction

task automatic replay_round(input int round);
  /*verilator no_inline_task*/
  logic [63:0] earlier[EVENT_COUNTERS], later[EVENT_COUNTERS];
  line_t target, partner, hot;
  bit write_back;
  int set, delay, seq_request, seq_read, bound;
  longint mark, swap_start, accepted, request_done, read_done, migration;
  logic [PC_W-1:0] pc;
  result_t r;
  string what, kind;
  bit error;

  set = round % SETS_PER_BANK;
  write_back = (round % 2 == 0);
  delay = replay_delay[(round/2)%REPLAY_DELAYS];
  pc = 12'h500 + 12'(16 * round);
  if (round == 0) target = line_of_addr(REPLAY_FIRST_ADDR);
  else target = make_line(0, set, 64'h6_0000 + 64'(round));
  partner = make_line(0, set, 64'h6_1000 + 64'(round));
  hot = make_line(0, set, 64'h6_2000 + 64'(round));
  kind = write_back ? "WriteBack" : "ReadUnique";
  what = $sformatf(
      "round %0d, %s of line %h, %0d cycles after the swapping WriteBack",
      round,
      kind,
      target,
      delay
  );
  expect_true(bank_of_line(target) == 0 && set_of_line(target) == set, $sformatf(
              "%s: line is not in bank 0 set %0d", what, set));

  // partner line in SRAM way 1
  apb_write(WAY_MASK_ADDR, REPLAY_CORE0_MASK, error);
  run(0, pc_cmd(CMD_STORE, partner, pc), r);
  run(0, pc_cmd(CMD_EVICT, partner, pc + 12'd1), r);

  // the target held in M by core 3 and bypassed by the L2, for the WriteBack case
  if (write_back) begin
    apb_write(WAY_MASK_ADDR + 12'h00C, 32'h0, error);
    wait_quiet();
    snapshot(earlier);
    run(3, pc_cmd(CMD_STORE, target, pc + 12'd2), r);
    expect_result(r, RSP_DATA, GRANT_E, {what, ": ReadUnique with no usable way"});
    wait_quiet();
    snapshot(later);
    expect_delta(earlier, later, 11, 1, {what, ": bypassed ReadUnique"});
  end
  apb_write(WAY_MASK_ADDR + 12'h00C, REPLAY_CORE3_MASK, error);

  // hot line in MRAM way 5, dirty in core 0
  run(0, pc_cmd(CMD_LOAD, hot, pc + 12'd3), r);
  expect_result(r, RSP_DATA, GRANT_E, {what, ": ReadShared of the hot line"});
  run(0, pc_cmd(CMD_STORE, hot, pc + 12'd3), r);
  wait_quiet();
  snapshot(earlier);

  // the swapping WriteBack, then core 3's request and another core's read of its line
  mark = cycle;
  void'(push_cmd(0, pc_cmd(CMD_EVICT, hot, pc + 12'd3)));
  wait_write_back(0, mark);
  swap_start = write_back_accept[0];
  tick(delay);
  if (write_back) begin
    seq_request = push_cmd(3, pc_cmd(CMD_EVICT, target, pc + 12'd4));
    wait_request(3, REQ_WRITE_BACK);
  end else begin
    seq_request = push_cmd(3, pc_cmd(CMD_STORE, target, pc + 12'd4));
    wait_request(3, REQ_READ_UNIQUE);
  end
  accepted = cycle;
  tick(REPLAY_READ_GAP);
  seq_read = push_cmd(1, pc_cmd(CMD_LOAD, target, pc + 12'd5));

  // both answers within the bound, with nothing else sent to the bank
  bound = replay_bound();
  request_done = -1;
  read_done = -1;
  while (cycle - accepted <= longint'(bound) && (request_done < 0 || read_done < 0)) begin
    tick();
    if (request_done < 0 && results[3][seq_request].done) request_done = cycle;
    if (read_done < 0 && results[1][seq_read].done) read_done = cycle;
  end
  migration = first_migration_after(0, swap_start);
  if (migration > accepted) replay_overlaps++;
  $display(
      "%s: WriteBack of the hot line at %0d, request accepted at %0d, migration reported at %0d, answers at %0d and %0d",
      test_name, swap_start, accepted, migration, request_done, read_done);
  soft_check(request_done >= 0, $sformatf(
             "%s: core 3 had no answer %0d cycles after its request was accepted (migration reported at cycle %0d)",
             what,
             bound,
             migration
             ));
  soft_check(read_done >= 0, $sformatf(
             "%s: core 1's ReadShared of the line had no answer within %0d cycles", what, bound));

  // A late answer is released by a miss of another line of the bank, so the run can go on.
  if (request_done < 0 || read_done < 0) begin
    longint released;
    replay_late++;
    released = cycle;
    load(2, make_line(0, (set + SETS_PER_BANK / 2) % SETS_PER_BANK, 64'h6_3000 + 64'(round)), r);
    wait_idle(60_000);
    $display("%s: %s: answered %0d cycles after a miss of another line of bank 0", test_name, what,
             cycle - released);
  end
  if (write_back) expect_result(results[3][seq_request], RSP_ACK, GRANT_I, {what, ": WriteBack"});
  else expect_result(results[3][seq_request], RSP_DATA, GRANT_E, {what, ": ReadUnique"});
  expect_true(results[1][seq_read].rsp_op == RSP_DATA, {what, ": ReadShared of the line"});

  wait_quiet();
  snapshot(later);
  soft_check(later[10] - earlier[10] >= 1, $sformatf(
             "%s: counter 10 did not move, so no swap ran", what));
  flush_cores();
  wait_quiet();
endtask

task automatic test_replay_wake();
  /*verilator no_inline_task*/
  int rounds;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 2 * REPLAY_DELAYS;
  set_learned();
  mig_configure(1, 24);
  for (int round = 0; round < rounds; round++) replay_round(round);
  $display(
      "%s: %0d rounds, core 3's request was accepted before the migration was reported in %0d, answered late in %0d",
      test_name, rounds, replay_overlaps, replay_late);
  soft_check(replay_overlaps > 0, "no round presented core 3's request while the swap ran");
  end_check();
endtask
