// Cover points of the way-pair power sequence of one bank.
`ifndef SYNTHESIS
module bt_pwr_pair_cover (
    input logic clk,
    input logic rst_n,

    // pair phases
    input logic drain_wait,
    input logic off_job,
    input logic off_run,
    input logic on_job,
    input logic on_run,
    input logic busy  // the pair in transition is still held by an MSHR
);

  c_pair_drain_wait :
  cover property (@(posedge clk) disable iff (!rst_n) drain_wait);
  c_pair_drain_busy :
  cover property (@(posedge clk) disable iff (!rst_n) drain_wait && busy);
  c_pair_off_job :
  cover property (@(posedge clk) disable iff (!rst_n) off_job);
  c_pair_off_run :
  cover property (@(posedge clk) disable iff (!rst_n) off_run);
  c_pair_gated :
  cover property (@(posedge clk) disable iff (!rst_n) off_run ##1 !off_run);
  c_pair_on_job :
  cover property (@(posedge clk) disable iff (!rst_n) on_job);
  c_pair_on_run :
  cover property (@(posedge clk) disable iff (!rst_n) on_run);

endmodule
`endif
