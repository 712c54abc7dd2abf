// Stream and waiting-prefetch properties of a stride prefetcher.
`ifndef SYNTHESIS

module bt_ingress_prefetch_checker #(
    parameter int STREAMS  = 4,
    parameter int STRIDE_W = 7
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     enable,
    input logic                                     candidate,
    input logic [$clog2(STREAMS)-1:0]               candidate_stream,
    input logic [        STREAMS-1:0]               waiting_q,
    input logic                                     offer_valid,
    input logic [$clog2(STREAMS)-1:0]               offer_stream,
    input logic                                     offer_taken,
    input logic                                     issued,
    input logic                                     dropped,
    input logic [        STREAMS-1:0]               stream_valid_q,
    input logic [        STREAMS-1:0][STRIDE_W-1:0] stride
);

  a_taken_only_when_offered :
  assert property (@(posedge clk) disable iff (!rst_n) offer_taken |-> offer_valid && enable);

  a_offer_is_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) offer_valid |-> waiting_q[offer_stream]);

  // No waiting prefetch is hidden from the ingress.
  a_waiting_offered :
  assert property (@(posedge clk) disable iff (!rst_n) waiting_q != '0 |-> offer_valid);

  // PREVIOUS CYCLE
  // These are not reset, so in the first cycle after a reset they still describe the last cycle
  // of the reset, and the properties that read them also require rst_n in the previous cycle.
  logic                       taken_past_q;
  logic [$clog2(STREAMS)-1:0] taken_stream_q;
  logic                       waited_past_q;
  logic                       displaced_past_q;
  logic [$clog2(STREAMS)-1:0] candidate_stream_q;

  always_ff @(posedge clk) begin
    taken_past_q       <= offer_taken && !(candidate && candidate_stream == offer_stream);
    taken_stream_q     <= offer_stream;
    waited_past_q      <= enable && candidate;
    displaced_past_q   <= candidate && waiting_q[candidate_stream];
    candidate_stream_q <= candidate_stream;
  end

  a_taken_leaves :
  assert property (@(posedge clk) disable iff (!rst_n) taken_past_q && $past(
      rst_n
  ) |-> !waiting_q[taken_stream_q]);

  a_issue_counted :
  assert property (@(posedge clk) disable iff (!rst_n) offer_taken |=> issued);

  a_candidate_waits :
  assert property (@(posedge clk) disable iff (!rst_n) waited_past_q && $past(
      rst_n
  ) |-> waiting_q[candidate_stream_q]);

  // A drop follows exactly a prefetch displaced from a waiting stream.
  a_drop_displaced :
  assert property (@(posedge clk) disable iff (!rst_n) dropped && $past(
      rst_n
  ) |-> displaced_past_q);

  a_off_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !enable |=> waiting_q == '0 && stream_valid_q == '0);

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
    .candidate_stream(update_stream_q),
    .waiting_q(waiting_q),
    .offer_valid(offer_valid),
    .offer_stream(offer_stream),
    .offer_taken(offer_taken),
    .issued(issued),
    .dropped(dropped),
    .stream_valid_q(stream_valid_q),
    .stride({stream_q[3].stride, stream_q[2].stride, stream_q[1].stride, stream_q[0].stride})
);

`endif
