// Macro command and read-tracking properties of one MRAM sub-array.
`ifndef SYNTHESIS
module bt_mramc_subarray_checker (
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
    input logic reads_waiting_i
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

endmodule

`endif
