// Request, step, result and buffer properties of the migration engine.
`ifndef SYNTHESIS
module bt_migrate_checker
  import bt_pkg::*;
  import bt_migrate_pkg::*;
#(
    parameter int SET_W = 10,
    parameter int BUFFER_W = 1,
    parameter int ANSWER_LIMIT = 20_000  // cycles from a request to the buffer's release
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    req_valid,
    input logic                                    req_ready,
    input logic                                    req_demote,
    input logic                                    step_valid,
    input logic                                    step_ready,
    input logic   [                1:0]            step_kind,
    input logic   [       BUFFER_W-1:0]            step_buffer,
    input logic   [          SET_W-1:0]            step_set,
    input logic   [         LINE_W-1:0]            step_data,
    input logic                                    done_valid,
    input logic   [       BUFFER_W-1:0]            done_buffer,
    input logic   [                1:0]            done_result,
    input logic                                    rsp_valid,
    input logic   [       BUFFER_W-1:0]            rsp_buffer,
    input logic   [MIGRATE_BUFFERS-1:0]            released,
    input logic                                    migration,
    input logic                                    over_threshold,
    input logic                                    alloc,
    input logic   [       BUFFER_W-1:0]            free_index,
    input phase_e [MIGRATE_BUFFERS-1:0]            phase,
    input logic   [MIGRATE_BUFFERS-1:0][SET_W-1:0] set,
    input logic   [MIGRATE_BUFFERS-1:0]            demote,
    input logic   [MIGRATE_BUFFERS-1:0]            hot_present,
    input logic   [MIGRATE_BUFFERS-1:0]            cold_present,
    input logic   [MIGRATE_BUFFERS-1:0]            cold_valid
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ONE MIGRATION PER SET
  logic set_clash;

  always_comb begin
    set_clash = 1'b0;
    for (int a = 0; a < MIGRATE_BUFFERS; a++) begin
      for (int b = a + 1; b < MIGRATE_BUFFERS; b++) begin
        if (phase[a] != PHASE_FREE && phase[b] != PHASE_FREE && set[a] == set[b]) begin
          set_clash = 1'b1;
        end
      end
    end
  end

  a_one_per_set :
  assert property (!set_clash)
  else $error("migrate: two buffers hold one set");

  // REQUESTS
  a_alloc_free :
  assert property (alloc |-> phase[free_index] == PHASE_FREE)
  else $error("migrate: request written into a busy buffer");

  a_demote_taken :
  assert property (req_valid && req_demote |-> req_ready)
  else $error("migrate: demotion refused, its line would be lost");

  // STEPS
  a_step_stable :
  assert property (step_valid && !step_ready |=> step_valid && $stable(
      step_kind
  ) && $stable(
      step_buffer
  ) && $stable(
      step_set
  ) && $stable(
      step_data
  ))
  else $error("migrate: step withdrawn or changed before it was taken");

  // In the first cycle after a reset the previous cycle shows the state from before the reset,
  // so properties that look back also require rst_n in the previous cycle.
  a_commit_below_threshold :
  assert property ($rose(
      step_valid
  ) && step_kind != 2'(STEP_READ) && step_kind != 2'(STEP_GIVE_UP) && $past(
      rst_n
  ) |-> $past(
      !over_threshold
  ))
  else $error("migrate: commit offered above the write-queue threshold");

  a_swap_has_data :
  assert property (step_valid && step_kind == 2'(STEP_SWAP) |-> hot_present[step_buffer]
                   && (cold_present[step_buffer] || !cold_valid[step_buffer]))
  else $error("migrate: swap commit offered before both lines are in its buffer");

  // RESULTS AND RESPONSES
  a_done_sent :
  assert property (done_valid |-> phase_sent(phase[done_buffer]))
  else $error("migrate: result for a buffer with no step in flight");

  a_done_legal :
  assert property (done_valid |-> done_result != 2'd3)
  else $error("migrate: unknown result code");

  a_give_up_not_cancelled :
  assert property (done_valid && phase[done_buffer] == PHASE_GIVE_UP_SENT
                   |-> done_result != 2'(RESULT_CANCEL))
  else $error("migrate: a give-up step was cancelled");

  a_rsp_expected :
  assert property (rsp_valid |-> (phase[rsp_buffer] == PHASE_READ_SENT
                   || phase[rsp_buffer] == PHASE_DATA) && !demote[rsp_buffer]
                   && !hot_present[rsp_buffer])
  else $error("migrate: MRAM line for a buffer that did not read one");

  logic released_busy;

  always_comb begin
    released_busy = 1'b0;
    for (int b = 0; b < MIGRATE_BUFFERS; b++) begin
      if (released[b] && phase[b] != PHASE_FREE) released_busy = 1'b1;
    end
  end

  a_released_free :
  assert property (!released_busy)
  else $error("migrate: release of a busy buffer");

  logic commit_done;

  assign commit_done = done_valid && phase[done_buffer] == PHASE_COMMIT_SENT
      && done_result == 2'(RESULT_DONE);

  a_migration_commit :
  assert property (migration && $past(rst_n) |-> $past(commit_done))
  else $error("migrate: migration counted without a commit");

  // EVERY REQUEST ANSWERED
  // Each taken request ends in a release within the limit.
  int unsigned busy_cycles[MIGRATE_BUFFERS];

  always_ff @(posedge clk) begin
    for (int b = 0; b < MIGRATE_BUFFERS; b++) begin
      if (!rst_n || phase[b] == PHASE_FREE) busy_cycles[b] <= 0;
      else busy_cycles[b] <= busy_cycles[b] + 1;
    end
  end

  for (genvar b = 0; b < MIGRATE_BUFFERS; b++) begin : g_answer
    a_answered :
    assert property (busy_cycles[b] < ANSWER_LIMIT)
    else $error("migrate: buffer %0d busy for %0d cycles", b, ANSWER_LIMIT);
  end

endmodule
`endif
