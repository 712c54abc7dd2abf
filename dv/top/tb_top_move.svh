// WRITEBACKS THAT MOVE A LINE OUT OF MRAM
// The move is not a fill, so the line keeps its signature and leaves with its reused bit set.
localparam logic [PC_W-1:0] MOVE_PC = 12'h700;
localparam logic [PC_W-1:0] MOVE_PC_NO_HIT = 12'h7A0;
localparam logic [PC_W-1:0] MOVE_PC_STAYS = 12'h7B0;
localparam int MOVE_ROUNDS = 12;
localparam int MOVE_WQ_RESET = 12;
localparam int MOVE_SRAM_WR = 700;
localparam int MOVE_MEM_RD = 700;
localparam int MOVE_TAG_WR = 0;

typedef enum int {
  MOVE_TO_SRAM,
  MOVE_NO_HIT,
  MOVE_STAYS_IN_MRAM
} move_case_e;

task automatic move_case(input move_case_e kind, input int writer, input int cleaner,
                         input logic [PC_W-1:0] pc);
  /*verilator no_inline_task*/
  logic [63:0] base[EVENT_COUNTERS], now[EVENT_COUNTERS];
  result_t r;
  line_t x;
  int index;
  string what;
  index = signature_of(writer, pc);
  what  = $sformatf("%s writer %0d cleaner %0d signature %0d", kind.name(), writer, cleaner, index);
  soft_check(!rule_model.touched[index], $sformatf("%s: signature already trained", what));

  // ReadShared miss, placed in MRAM by the static rule
  x = fresh_line();
  wait_quiet();
  snapshot(base);
  run(writer, pc_cmd(CMD_LOAD, x, pc), r);
  expect_result(r, RSP_DATA, GRANT_E, {what, ": ReadShared miss"});
  expect_event(bt_ref_place_pkg::demand_event(index, REQ_READ_SHARED, REUSE_LONG));
  wait_quiet();
  snapshot(now);
  expect_delta(base, now, 4, 1, {what, ": fill"});
  expect_delta(base, now, 11, 0, {what, ": fill"});
  soft_check(now[9] != base[9], $sformatf("%s: the fill wrote no MRAM line", what));

  // silent store, then WriteBack (or Evict of the clean line)
  if (kind != MOVE_NO_HIT) begin
    run(writer, pc_cmd(CMD_STORE, x, pc), r);
    expect_true(r.hit, $sformatf("%s: store to a line held in E left the core", what));
  end
  if (kind == MOVE_TO_SRAM) set_wq_threshold(0);
  base = now;
  run(writer, pc_cmd(CMD_EVICT, x, pc), r);
  expect_result(r, RSP_ACK, GRANT_I, {what, kind == MOVE_NO_HIT ? ": Evict" : ": WriteBack"});
  if (kind == MOVE_TO_SRAM) set_wq_threshold(MOVE_WQ_RESET);
  if (kind != MOVE_NO_HIT) begin
    expect_event(bt_ref_place_pkg::demand_event(index, REQ_WRITE_BACK, REUSE_MEDIUM));
  end
  wait_quiet();
  snapshot(now);
  expect_delta(base, now, 2, kind == MOVE_TO_SRAM ? 1 : 0, {what, ": SRAM write hits"});
  expect_delta(base, now, 3, kind == MOVE_STAYS_IN_MRAM ? 1 : 0, {what, ": MRAM write hits"});
  expect_delta(base, now, 5, kind == MOVE_NO_HIT ? 0 : 1, {what, ": WriteBacks"});
  expect_delta(base, now, 10, 0, {what, ": migrations"});
  if (kind == MOVE_TO_SRAM) expect_delta(base, now, 9, 0, {what, ": MRAM line writes"});
  if (kind == MOVE_STAYS_IN_MRAM) begin
    soft_check(now[9] != base[9], $sformatf("%s: the WriteBack wrote no MRAM line", what));
  end

  // CleanInvalid from another core, the line leaves with its reused bit
  run(cleaner, pc_cmd(CMD_CLEAN_INVALID, x, pc), r);
  expect_result(r, RSP_ACK, GRANT_I, {what, ": CleanInvalid"});
  expect_state(writer, x, MESI_I, {what, ": writer after the CleanInvalid"});
  expect_event(bt_ref_place_pkg::leave_event(index, kind != MOVE_NO_HIT));
  wait_quiet();
  expect_memory_latest(x, what);
  expect_entry(index, what);
endtask

task automatic test_move_reused();
  /*verilator no_inline_task*/
  longint unsigned sram_short, mram_short, sram_medium, mram_medium;
  int writer, cleaner;

  train_setup();
  mig_set_weight(W_SRAM_WR, MOVE_SRAM_WR);
  mig_set_weight(W_MEM_RD, MOVE_MEM_RD);
  mig_set_weight(W_TAG_WR, MOVE_TAG_WR);
  rule_cfg.e_sram_wr = 16'(MOVE_SRAM_WR);
  rule_cfg.e_mem_rd  = 16'(MOVE_MEM_RD);
  rule_cfg.e_tag_wr  = 16'(MOVE_TAG_WR);

  // The expected entries train the WriteBack as a medium hit. These weights make a short write
  // hit add the same sums, so the result does not hang on which class the moved line takes.
  bt_ref_place_pkg::energy_terms(rule_cfg, 1'b1, REUSE_SHORT, sram_short, mram_short);
  bt_ref_place_pkg::energy_terms(rule_cfg, 1'b1, REUSE_MEDIUM, sram_medium, mram_medium);
  expect_true(sram_short == sram_medium && mram_short == mram_medium,
              "short and medium write hits train differently with the chosen weights");

  // controls
  move_case(MOVE_NO_HIT, 1, 3, MOVE_PC_NO_HIT);
  move_case(MOVE_STAYS_IN_MRAM, 2, 0, MOVE_PC_STAYS);

  // every writer with each of the other three cores as cleaner
  for (int k = 0; k < MOVE_ROUNDS; k++) begin
    writer  = k % NUM_CORES;
    cleaner = (writer + 1 + (k / NUM_CORES) % (NUM_CORES - 1)) % NUM_CORES;
    move_case(MOVE_TO_SRAM, writer, cleaner, MOVE_PC + 12'(k));
  end
  end_check();
endtask
