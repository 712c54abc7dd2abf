// Push and pop rules of the flip-flop queue.
`ifndef SYNTHESIS
module bt_flop_fifo_checker #(
    parameter int DEPTH = 2
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push,
    input logic                       full,
    input logic                       pop,
    input logic                       head_valid,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH);

endmodule

bind bt_flop_fifo bt_flop_fifo_checker #(
    .DEPTH(DEPTH)
) u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push),
    .full      (full),
    .pop       (pop),
    .head_valid(head_valid),
    .count     (count_q)
);

`endif
