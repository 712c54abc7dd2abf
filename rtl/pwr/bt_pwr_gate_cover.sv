// Cover points of the idle clock gate of one bank.
`ifndef SYNTHESIS
module bt_pwr_gate_cover (
    input logic clk,
    input logic rst_n,
    input logic gate_en,
    input logic wake,
    input logic clock_en
);

  c_gate_stop :
  cover property (@(posedge clk) disable iff (!rst_n) gate_en && clock_en ##1 !clock_en);
  c_gate_wake :
  cover property (@(posedge clk) disable iff (!rst_n) !clock_en ##1 clock_en && wake);

endmodule
`endif
