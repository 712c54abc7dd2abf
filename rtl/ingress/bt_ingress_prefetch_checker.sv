// Stream and issue-slot properties of a stride prefetcher.
`ifndef SYNTHESIS

module bt_ingress_prefetch_checker #(
    parameter int STREAMS  = 4,
    parameter int STRIDE_W = 7
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             enable,
    input logic                             candidate,
    input logic                             slot_valid_q,
    input logic                             slot_second_q,
    input logic                             offer_taken,
    input logic                             issued,
    input logic                             dropped,
    input logic [STREAMS-1:0]               stream_valid_q,
    input logic [STREAMS-1:0][STRIDE_W-1:0] stride
);

  a_taken_only_when_offered :
  assert property (@(posedge clk) disable iff (!rst_n) offer_taken |-> slot_valid_q && enable);

  a_offer_ends_after_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
                   slot_valid_q && slot_second_q && !candidate |=> !slot_valid_q);

  a_displaced_offer_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
                   enable && slot_valid_q && candidate && !offer_taken |=> dropped);

  a_off_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !enable |=> !slot_valid_q && stream_valid_q == '0);

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !(issued && dropped));

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    a_stride_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
                     stream_valid_q[stream] |-> stride[stream] != {1'b1, (STRIDE_W - 1)'(0)});
  end

endmodule

bind bt_ingress_prefetch bt_ingress_prefetch_checker #(
    .STREAMS (Streams),
    .STRIDE_W(StrideW)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .enable(enable),
    .candidate(candidate),
    .slot_valid_q(slot_valid_q),
    .slot_second_q(slot_second_q),
    .offer_taken(offer_taken),
    .issued(issued),
    .dropped(dropped),
    .stream_valid_q(stream_valid_q),
    .stride({stream_q[3].stride, stream_q[2].stride, stream_q[1].stride, stream_q[0].stride})
);

`endif
