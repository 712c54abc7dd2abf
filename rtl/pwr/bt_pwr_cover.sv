// Cover points of the cluster power sequence.
`ifndef SYNTHESIS
module bt_pwr_cover (
    input logic clk,
    input logic rst_n,

    // sequencer phases
    input logic idle,
    input logic deny,
    input logic quiesce,
    input logic drain_start,
    input logic drain,
    input logic checkpoint,
    input logic accept,
    input logic abort
);

  // PHASES
  c_quiesce :
  cover property (@(posedge clk) disable iff (!rst_n) quiesce);
  c_drain_start :
  cover property (@(posedge clk) disable iff (!rst_n) drain_start);
  c_drain :
  cover property (@(posedge clk) disable iff (!rst_n) drain);
  c_checkpoint :
  cover property (@(posedge clk) disable iff (!rst_n) checkpoint);
  c_accept :
  cover property (@(posedge clk) disable iff (!rst_n) accept);

  // DENY AND ABORT
  c_deny_at_request :
  cover property (@(posedge clk) disable iff (!rst_n) idle ##1 deny);
  c_deny_after_abort :
  cover property (@(posedge clk) disable iff (!rst_n) abort ##1 deny);
  c_abort_in_quiesce :
  cover property (@(posedge clk) disable iff (!rst_n) quiesce ##1 abort);
  c_abort_in_drain :
  cover property (@(posedge clk) disable iff (!rst_n) drain ##1 abort);
  c_abort_in_checkpoint :
  cover property (@(posedge clk) disable iff (!rst_n) checkpoint ##1 abort);

endmodule
`endif
