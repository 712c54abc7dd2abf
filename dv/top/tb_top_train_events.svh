// TRAINING EVENTS FROM THE PORTS
// The expected entries come from the training rules alone: each test applies the events that its
// requests must send to a predictor model of its own, and never looks at the banks' events to
// build them. The predictor monitored inside bt_l2 is compared as well, so a mismatch tells a
// wrong event from wrong predictor arithmetic.
localparam logic [11:0] TAG_RD_WEIGHT_ADDR = 12'h040;
localparam logic [11:0] TAG_WR_WEIGHT_ADDR = 12'h044;

bt_ref_place_pkg::bt_ref_place rule_model;
place_cfg_t rule_cfg;

task automatic read_pred_entry(input int index, output logic [2:0][31:0] seen);
  /*verilator no_inline_task*/
  bit error;
  apb_write(PRED_INDEX_ADDR, 32'(index), error);
  tick(PRED_SETTLE);
  for (int w = 0; w < 3; w++) apb_read(PRED_DATA_ADDR + 12'(4 * w), seen[w], error);
endtask

task automatic expect_entry(input int index, input string what);
  /*verilator no_inline_task*/
  logic [2:0][31:0] seen, expected;
  string diff;
  read_pred_entry(index, seen);
  expected = rule_model.pred_data(index);
  diff = bt_ref_place_pkg::pred_data_diff(seen, expected);
  $display("%s: %s: entry %0d accesses %0d writes %0d SRAM sum 0x%0h MRAM sum 0x%0h dead %0d",
           test_name, what, index, expected[0][26:19], expected[2][27:20], expected[1][19:0],
           expected[2][19:0], expected[0][17:16]);
  soft_check(diff == "", $sformatf(
             "%s: PRED_DATA of entry %0d differs from the training rules (seen/expected):%s",
             what,
             index,
             diff
             ));
  diff = bt_ref_place_pkg::pred_data_diff(place_model.pred_data(index), expected);
  soft_check(
      diff == "", $sformatf(
      "%s: the events the banks sent train entry %0d otherwise (sent/rules):%s", what, index, diff
      ));
endtask

function automatic void expect_event(input place_event_t event_in);
  /*verilator no_inline_task*/
  rule_model.apply(event_in, rule_cfg);
endfunction

task automatic train_setup();
  /*verilator no_inline_task*/
  rule_model = new();
  rule_cfg   = bt_ref_place_pkg::default_cfg();
  set_learned();
endtask

// Every request carries its own PC, so that no signature is shared by accident.
function automatic cmd_t pc_cmd(input cmd_kind_e kind, input line_t line,
                                input logic [PC_W-1:0] pc);
  /*verilator no_inline_task*/
  cmd_t cmd;
  cmd = new_cmd(kind, line);
  cmd.pc = pc;
  return cmd;
endfunction

// READ FLOWS THAT TRAIN AS READS
// With E_TAG_RD 1 and E_TAG_WR 100 a read and a write give different sums for every reuse
// class, so the write count and both sums show the access type the entry was trained with.
localparam logic [PC_W-1:0] TRAIN_PC_UNIQUE = 12'h311;
localparam logic [PC_W-1:0] TRAIN_PC_UNLISTED = 12'h322;
localparam logic [PC_W-1:0] TRAIN_PC_FILL = 12'h333;
localparam logic [PC_W-1:0] TRAIN_PC_READER = 12'h344;
localparam logic [PC_W-1:0] TRAIN_PC_WINNER = 12'h355;
localparam logic [PC_W-1:0] TRAIN_PC_LOSER = 12'h366;

task automatic test_train_reads();
  /*verilator no_inline_task*/
  result_t r, won, lost;
  line_t x;
  cmd_t  cmd;
  int seq_won, seq_lost;
  bit error;

  train_setup();
  apb_write(TAG_RD_WEIGHT_ADDR, 32'd1, error);
  apb_write(TAG_WR_WEIGHT_ADDR, 32'd100, error);
  rule_cfg.e_tag_rd = 16'd1;
  rule_cfg.e_tag_wr = 16'd100;

  // ReadUnique miss of a fresh line
  x = fresh_line();
  run(0, pc_cmd(CMD_STORE, x, TRAIN_PC_UNIQUE), r);
  expect_result(r, RSP_DATA, GRANT_E, "ReadUnique miss");
  expect_event(bt_ref_place_pkg::demand_event(
               signature_of(0, TRAIN_PC_UNIQUE), REQ_READ_UNIQUE, REUSE_LONG));

  // CleanUnique from a core that is not listed, for a line the L2 does not hold
  x = fresh_line();
  cmd = pc_cmd(CMD_RAW, x, TRAIN_PC_UNLISTED);
  cmd.opcode = REQ_CLEAN_UNIQUE;
  run(1, cmd, r);
  expect_result(r, RSP_DATA, GRANT_E, "CleanUnique from a core that is not listed");
  expect_event(bt_ref_place_pkg::demand_event(
               signature_of(1, TRAIN_PC_UNLISTED), REQ_CLEAN_UNIQUE, REUSE_LONG));

  // CleanUnique whose copy is invalidated on the way, a hit in MRAM on a line filled by a read
  x = fresh_line();
  run(2, pc_cmd(CMD_LOAD, x, TRAIN_PC_FILL), r);
  expect_event(bt_ref_place_pkg::demand_event(
               signature_of(2, TRAIN_PC_FILL), REQ_READ_SHARED, REUSE_LONG));
  run(3, pc_cmd(CMD_LOAD, x, TRAIN_PC_READER), r);
  expect_result(r, RSP_DATA, GRANT_S, "ReadShared hit with an E holder");
  expect_event(bt_ref_place_pkg::demand_event(
               signature_of(2, TRAIN_PC_FILL), REQ_READ_SHARED, REUSE_MEDIUM));
  snoop_hold[2] = 1;
  seq_won = push_cmd(3, pc_cmd(CMD_STORE, x, TRAIN_PC_WINNER));
  wait_snoop(2, x);
  seq_lost = push_cmd(2, pc_cmd(CMD_STORE, x, TRAIN_PC_LOSER));
  wait_request(2, REQ_CLEAN_UNIQUE);
  snoop_hold[2] = 0;
  wait_idle();
  won  = results[3][seq_won];
  lost = results[2][seq_lost];
  expect_result(won, RSP_ACK, GRANT_E, "CleanUnique that won");
  expect_result(lost, RSP_DATA, GRANT_E, "CleanUnique after losing the copy");
  expect_event(bt_ref_place_pkg::demand_event(
               signature_of(2, TRAIN_PC_FILL), REQ_CLEAN_UNIQUE, REUSE_MEDIUM));

  wait_quiet();
  expect_entry(signature_of(0, TRAIN_PC_UNIQUE), "ReadUnique miss");
  expect_entry(signature_of(1, TRAIN_PC_UNLISTED),
               "CleanUnique miss from a core that is not listed");
  expect_entry(signature_of(2, TRAIN_PC_FILL),
               "ReadShared fill, ReadShared hit, CleanUnique with data");
  expect_entry(signature_of(3, TRAIN_PC_READER), "ReadShared hit, request signature");
  expect_entry(signature_of(3, TRAIN_PC_WINNER), "CleanUnique answered with Ack");
  expect_entry(signature_of(2, TRAIN_PC_LOSER), "CleanUnique with data, request signature");
  end_check();
endtask

// EVICTION EVENTS OF CLEAN-INVALIDATES
// Each line is filled by a ReadShared miss and never hit, so it leaves the L2 with its reused
// bit clear and the dead counter of its signature must reach 1.
typedef enum int {
  LEAVE_CORE_NO_HOLDER,
  LEAVE_CORE_CLEAN_HOLDER,
  LEAVE_CORE_DIRTY_HOLDER,
  LEAVE_MAINT_NO_HOLDER,
  LEAVE_MAINT_CLEAN_HOLDER
} leave_case_e;

task automatic leave_case(input leave_case_e kind, input logic [PC_W-1:0] pc);
  /*verilator no_inline_task*/
  result_t r;
  line_t   x;
  int filler, requester;
  bit done;
  filler = int'(kind) % NUM_CORES;
  requester = (filler + 1) % NUM_CORES;
  x = fresh_line();
  run(filler, pc_cmd(CMD_LOAD, x, pc), r);
  expect_result(r, RSP_DATA, GRANT_E, {kind.name(), ": ReadShared miss"});
  expect_event(bt_ref_place_pkg::demand_event(signature_of(filler, pc), REQ_READ_SHARED, REUSE_LONG
               ));
  case (kind)
    LEAVE_CORE_NO_HOLDER, LEAVE_MAINT_NO_HOLDER: evict(filler, x, r);
    LEAVE_CORE_DIRTY_HOLDER: begin
      run(filler, pc_cmd(CMD_STORE, x, pc), r);
      expect_true(r.hit, "store to a line held in E left the core");
    end
    default: ;
  endcase
  wait_quiet();

  if (kind == LEAVE_MAINT_NO_HOLDER || kind == LEAVE_MAINT_CLEAN_HOLDER) begin
    maint_addr(MAINT_CLEAN_INV_ADDR, x, {kind.name(), ": clean-invalidate by address"}, done);
  end else begin
    clean(requester, x, 1, r);
    expect_result(r, RSP_ACK, GRANT_I, {kind.name(), ": CleanInvalid"});
  end
  expect_state(filler, x, MESI_I, {kind.name(), ": filler after the clean-invalidate"});
  expect_event(bt_ref_place_pkg::leave_event(signature_of(filler, pc), 1'b0));
  wait_quiet();
  expect_memory_latest(x, kind.name());
  expect_entry(signature_of(filler, pc), kind.name());
endtask

task automatic test_evict_events();
  /*verilator no_inline_task*/
  train_setup();
  leave_case(LEAVE_CORE_NO_HOLDER, 12'h411);
  leave_case(LEAVE_CORE_CLEAN_HOLDER, 12'h422);
  leave_case(LEAVE_CORE_DIRTY_HOLDER, 12'h433);
  leave_case(LEAVE_MAINT_NO_HOLDER, 12'h444);
  leave_case(LEAVE_MAINT_CLEAN_HOLDER, 12'h455);
  end_check();
endtask
