// Order, hold and beat-count properties of one core's response and snoop channels.
`ifndef SYNTHESIS

module bt_ingress_egress_checker
  import bt_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic      [      NUM_BANKS-1:0] msg_valid,
    input core_msg_t [      NUM_BANKS-1:0] msg,
    input logic      [      NUM_BANKS-1:0] msg_ready,
    input logic                            rsp_valid,
    input logic                            rsp_ready,
    input logic      [$bits(rsp_op_e)-1:0] rsp_opcode,
    input logic      [       REQ_ID_W-1:0] rsp_id,
    input logic      [         BEAT_W-1:0] rsp_data,
    input logic                            rsp_last,
    input logic                            snp_valid,
    input logic                            snp_ready,
    input logic      [       SNP_ID_W-1:0] snp_id,
    input logic      [         ADDR_W-1:0] snp_addr,
    input logic      [         BANK_W-1:0] rsp_bank_q,
    input logic      [         BANK_W-1:0] snp_bank_q
);

  localparam int BeatW = $clog2(BEATS_PER_LINE);

  // BANK STREAMS
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    a_msg_held :
    assert property (@(posedge clk) disable iff (!rst_n)
                     msg_valid[bank] && !msg_ready[bank] |=>
                     msg_valid[bank] && $stable(
        msg[bank]
    ));
  end

  // ORDER RULE
  // A bank never has messages on both channels of a core at once, and a channel loads a
  // bank's next message only in the cycle the previous one completes.
  a_one_message_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(rsp_valid && snp_valid && rsp_bank_q == snp_bank_q));

  // HOLD
  a_rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp_opcode
  ) && $stable(
      rsp_id
  ) && $stable(
      rsp_data
  ) && $stable(
      rsp_last
  ));

  a_snp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   snp_valid && !snp_ready |=> snp_valid && $stable(
      snp_id
  ) && $stable(
      snp_addr
  ));

  a_rsp_no_interleave :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid && rsp_ready && !rsp_last |=>
                   rsp_valid && $stable(
      rsp_opcode
  ) && $stable(
      rsp_id
  ) && $stable(
      rsp_bank_q
  ));

  a_snp_line_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   snp_valid |-> snp_addr[OFFSET_W-1:0] == '0 && snp_id[SNP_SLOT_W+:BANK_W] ==
                   snp_bank_q);

  // BEAT COUNT
  logic [BeatW-1:0] beats_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_q <= '0;
    end else if (rsp_valid && rsp_ready) begin
      beats_q <= rsp_last ? '0 : beats_q + 1'b1;
    end
  end

  a_rsp_beat_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid && rsp_last |->
                   (rsp_opcode == RSP_DATA) == (int'(beats_q) == BEATS_PER_LINE - 1));

  a_rsp_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid && rsp_opcode != RSP_DATA |-> rsp_last);

endmodule

bind bt_ingress_egress bt_ingress_egress_checker u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .msg_valid (msg_valid),
    .msg       (msg),
    .msg_ready (msg_ready),
    .rsp_valid (rsp_valid),
    .rsp_ready (rsp_ready),
    .rsp_opcode(rsp_opcode),
    .rsp_id    (rsp_id),
    .rsp_data  (rsp_data),
    .rsp_last  (rsp_last),
    .snp_valid (snp_valid),
    .snp_ready (snp_ready),
    .snp_id    (snp_id),
    .snp_addr  (snp_addr),
    .rsp_bank_q(rsp_bank_q),
    .snp_bank_q(snp_bank_q)
);

`endif
