// Macro command and read-tracking properties of one MRAM sub-array.
`ifndef SYNTHESIS
module bt_mramc_subarray_checker
  import bt_pkg::*;
  import bt_mramc_pkg::*;
#(
    // The proof gives 154 cycles under reads of this sub-array alone. The read issue is shared
    // by the four sub-arrays, so each of the reads let ahead of an aged command can wait two
    // more cycles for the other three, in the compare and in the write phase.
    parameter int WRITE_BOUND = 154 + 4 * MRAM_RQ_ENTRIES
) (
    input logic clk,
    input logic rst_n,
    input logic cmd_valid,
    input logic macro_busy,
    input logic macro_rd_valid,
    input logic macro_wr_done,
    input logic inflight_empty,
    input logic read_issue_i,
    input logic compare_issue,
    input logic write_issue,
    input logic write_waiting,
    input logic write_urgent,
    input logic reads_waiting_i,
    input logic start_o,
    input logic finish_o,
    input finish_e finish_kind_o,
    input logic skip_o,
    input logic restart_i,
    input logic verify_fail_o
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_cmd_not_busy :
  assert property (cmd_valid |-> !macro_busy)
  else $error("mramc: macro command while busy");

  a_one_command :
  assert property ($onehot0({read_issue_i, compare_issue, write_issue}))
  else $error("mramc: two macro commands in one cycle");

  a_return_tracked :
  assert property (macro_rd_valid |-> !inflight_empty)
  else $error("mramc: macro read data with no read in flight");

  a_done_expected :
  assert property (macro_wr_done |-> write_waiting)
  else $error("mramc: macro write done with no write in flight");

  a_urgent_command_issues :
  assert property (write_urgent && !macro_busy && !reads_waiting_i |-> compare_issue || write_issue)
  else $error("mramc: an aged write command did not take the free macro");

  a_no_read_after_urgent :
  assert property (write_urgent && !reads_waiting_i |-> !read_issue_i)
  else $error("mramc: a read newer than an aged write command went ahead of it");

  // ATTEMPT TRACKING
  logic        active_q;
  int unsigned age_q;
  int unsigned writes_q;
  int unsigned fails_q;
  logic        restarted_q;
  logic        failed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      age_q       <= 0;
      writes_q    <= 0;
      fails_q     <= 0;
      restarted_q <= 1'b0;
      failed_q    <= 1'b0;
    end else if (start_o) begin
      active_q    <= 1'b1;
      age_q       <= 0;
      writes_q    <= 0;
      fails_q     <= 0;
      restarted_q <= 1'b0;
      failed_q    <= 1'b0;
    end else if (finish_o) begin
      active_q <= 1'b0;
    end else if (active_q) begin
      age_q <= age_q + 1;
      if (write_issue) writes_q <= writes_q + 1;
      if (verify_fail_o) fails_q <= fails_q + 1;
      if (restart_i) restarted_q <= 1'b1;
      if (verify_fail_o) failed_q <= 1'b1;
    end
  end

  // WRITES
  a_free_written_once :
  assert property (finish_o && finish_kind_o == FINISH_FREE && !restarted_q && !skip_o |->
                   writes_q - fails_q - 32'(verify_fail_o) == 1)
  else
    $error("mramc: freed entry has %0d verified writes", writes_q - fails_q - 32'(verify_fail_o));

  a_skip_not_written :
  assert property (finish_o && skip_o |-> writes_q == 0)
  else $error("mramc: skipped entry was written");

  a_write_bound :
  assert property (active_q && !restarted_q && !failed_q |-> age_q <= WRITE_BOUND)
  else $error("mramc: write still in its sub-array after %0d cycles", age_q);

endmodule

`endif

