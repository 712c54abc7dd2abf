// Cover points of the migration outcomes of one bank.
`ifndef SYNTHESIS
module bt_migrate_cover
  import bt_pkg::*;
  import bt_migrate_pkg::*;
#(
    parameter int BUFFER_W = 1
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        done_valid,
    input logic   [       BUFFER_W-1:0]                done_buffer,
    input logic   [                1:0]                done_result,
    input logic                                        over_threshold,
    input phase_e [MIGRATE_BUFFERS-1:0]                phase,
    input logic   [MIGRATE_BUFFERS-1:0]                demote,
    input logic   [MIGRATE_BUFFERS-1:0]                offered,
    input logic   [MIGRATE_BUFFERS-1:0][BACKOFF_W-1:0] backoff
);

  logic   done;
  logic   retry;
  logic   cancel;
  phase_e done_phase;
  logic   done_demote;
  logic   commit_done;
  logic   commit_cancel;
  logic   swap_backoff_end;
  logic   demotion_backoff_end;

  assign done = done_valid && done_result == 2'(RESULT_DONE);
  assign retry = done_valid && done_result == 2'(RESULT_RETRY);
  assign cancel = done_valid && done_result == 2'(RESULT_CANCEL);
  assign done_phase = phase[done_buffer];
  assign done_demote = demote[done_buffer];
  assign commit_done = done && done_phase == PHASE_COMMIT_SENT;
  assign commit_cancel = cancel && done_phase == PHASE_COMMIT_SENT;

  // A commit held above the threshold for the whole backoff ends the swap or gives up the
  // demotion.
  always_comb begin
    swap_backoff_end = 1'b0;
    demotion_backoff_end = 1'b0;
    for (int b = 0; b < MIGRATE_BUFFERS; b++) begin
      if (phase[b] == PHASE_COMMIT && !offered[b] && over_threshold
          && backoff[b] == BACKOFF_W'(BACKOFF_LIMIT - 1)) begin
        if (demote[b]) demotion_backoff_end = 1'b1;
        else swap_backoff_end = 1'b1;
      end
    end
  end

  // OUTCOMES
  c_swap :
  cover property (@(posedge clk) disable iff (!rst_n) commit_done && !done_demote);
  c_demotion :
  cover property (@(posedge clk) disable iff (!rst_n) commit_done && done_demote);
  c_give_up :
  cover property (@(posedge clk) disable iff (!rst_n) done && done_phase == PHASE_GIVE_UP_SENT);
  c_cancel_read :
  cover property (@(posedge clk) disable iff (!rst_n) cancel && done_phase == PHASE_READ_SENT);
  c_cancel_swap :
  cover property (@(posedge clk) disable iff (!rst_n) commit_cancel && !done_demote);
  c_cancel_demotion :
  cover property (@(posedge clk) disable iff (!rst_n) commit_cancel && done_demote);
  c_retry :
  cover property (@(posedge clk) disable iff (!rst_n) retry);

  // BACKOFF
  c_swap_backoff_end :
  cover property (@(posedge clk) disable iff (!rst_n) swap_backoff_end);
  c_demotion_backoff_end :
  cover property (@(posedge clk) disable iff (!rst_n) demotion_backoff_end);

endmodule
`endif
