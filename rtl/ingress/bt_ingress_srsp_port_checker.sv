// Beat and hold rules of a core snoop-response port.
`ifndef SYNTHESIS

module bt_ingress_srsp_port_checker
  import bt_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              srsp_valid,
    input logic                              srsp_ready,
    input logic [              SNP_ID_W-1:0] srsp_id,
    input logic [      $bits(snp_rsp_e)-1:0] srsp_resp,
    input logic                              srsp_last,
    input logic [$clog2(BEATS_PER_LINE)-1:0] beat_q
);

  logic dirty;
  assign dirty = srsp_resp == SRSP_HIT_DIRTY;

  a_srsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   srsp_valid && !srsp_ready |=> srsp_valid && $stable(
      srsp_id
  ) && $stable(
      srsp_resp
  ) && $stable(
      srsp_last
  ));

  a_srsp_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
                   srsp_valid && srsp_ready |->
                   srsp_last == (!dirty || int'(beat_q) == BEATS_PER_LINE - 1));

endmodule

bind bt_ingress_srsp_port bt_ingress_srsp_port_checker u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .srsp_valid(srsp_valid),
    .srsp_ready(srsp_ready),
    .srsp_id   (srsp_id),
    .srsp_resp (srsp_resp),
    .srsp_last (srsp_last),
    .beat_q    (beat_q)
);

`endif
