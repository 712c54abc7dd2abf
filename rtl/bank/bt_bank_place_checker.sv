// Room of the bank's predictor event queue.
`ifndef SYNTHESIS
module bt_bank_place_checker
  import bt_bank_pkg::*;
#(
    parameter int COUNT_W = $clog2(EVENT_FIFO_DEPTH) + 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               drop_push,
    input logic [        1:0] event_push,
    input logic               pop,
    input logic [COUNT_W-1:0] count
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [COUNT_W+1:0] pushes;

  assign pushes = (COUNT_W + 2)'(drop_push) + (COUNT_W + 2)'(event_push[0])
      + (COUNT_W + 2)'(event_push[1]);

  // P0 keeps room for every pass in flight, so no push finds the queue full
  a_event_room :
  assert property ((COUNT_W + 2)'(count) + pushes - (COUNT_W + 2)'(pop)
                   <= (COUNT_W + 2)'(EVENT_FIFO_DEPTH));

  a_pop_valid :
  assert property (pop |-> count != '0);

  a_count_bound :
  assert property (count <= COUNT_W'(EVENT_FIFO_DEPTH));

endmodule
`endif
