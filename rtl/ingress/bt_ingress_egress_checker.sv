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
    input logic      [         BANK_W-1:0] snp_bank_q,
    input logic      [      NUM_BANKS-1:0] rsp_request,
    input logic      [      NUM_BANKS-1:0] rsp_grant_vec,
    input logic                            rsp_free,
    input logic      [      NUM_BANKS-1:0] snp_request,
    input logic      [      NUM_BANKS-1:0] snp_grant_vec,
    input logic                            snp_free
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

  // PROOF PROPERTIES
  // The bank order that make formal proves on this unit, checked with the real messages. Each
  // bank's accepted messages are kept in order, and a message that starts on either channel
  // must be the oldest of its bank.
  localparam int OrderDepth = 4;

  typedef struct packed {
    logic                   is_snoop;
    logic [REQ_ID_W-1:0]    id;
    logic [SNP_SLOT_W-1:0]  slot;
    logic [LINE_ADDR_W-1:0] line;
  } order_t;

  order_t [NUM_BANKS-1:0][OrderDepth-1:0] order_q;
  logic [NUM_BANKS-1:0][2:0] order_count_q;
  logic rsp_busy_q;
  logic snp_busy_q;
  logic rsp_start;
  logic snp_start;

  assign rsp_start = rsp_valid && !rsp_busy_q;
  assign snp_start = snp_valid && !snp_busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_count_q <= '0;
      rsp_busy_q <= 1'b0;
      snp_busy_q <= 1'b0;
    end else begin
      rsp_busy_q <= rsp_valid && !(rsp_ready && rsp_last);
      snp_busy_q <= snp_valid && !snp_ready;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        logic [2:0] count;
        count = order_count_q[bank];
        if (((rsp_start && int'(rsp_bank_q) == bank) || (snp_start && int'(snp_bank_q) == bank))
            && count != '0) begin
          for (int k = 0; k < OrderDepth - 1; k++) order_q[bank][k] <= order_q[bank][k+1];
          count = count - 1'b1;
        end
        if (msg_valid[bank] && msg_ready[bank] && int'(count) < OrderDepth) begin
          order_q[bank][count[1:0]] <= '{
              is_snoop: msg[bank].is_snoop,
              id: msg[bank].is_snoop ? '0 : msg[bank].id,
              slot: msg[bank].is_snoop ? msg[bank].snp_slot : '0,
              line: msg[bank].is_snoop ? msg[bank].line_addr : '0
          };
          count = count + 1'b1;
        end
        order_count_q[bank] <= count;
      end
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_order
    a_order_room :
    assert property (@(posedge clk) disable iff (!rst_n) int'(order_count_q[bank]) <= OrderDepth);
  end

  a_rsp_bank_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_start |-> order_count_q[rsp_bank_q] != '0
                   && !order_q[rsp_bank_q][0].is_snoop && order_q[rsp_bank_q][0].id == rsp_id)
  else $error("ingress egress: response of bank %0d out of its bank's order", rsp_bank_q);

  a_snp_bank_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   snp_start |-> order_count_q[snp_bank_q] != '0
                   && order_q[snp_bank_q][0].is_snoop
                   && order_q[snp_bank_q][0].slot == snp_id[SNP_SLOT_W-1:0]
                   && order_q[snp_bank_q][0].line == snp_addr[ADDR_W-1:OFFSET_W])
  else $error("ingress egress: snoop of bank %0d out of its bank's order", snp_bank_q);

  // Arbiter bound
  // A bank that asks for a channel keeps asking until its grant is taken, and at most
  // NUM_BANKS - 1 grants to other banks are taken meanwhile.
  logic [NUM_BANKS-1:0][BANK_W:0] rsp_passed_q;
  logic [NUM_BANKS-1:0][BANK_W:0] snp_passed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_passed_q <= '0;
      snp_passed_q <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (!rsp_request[bank] || (rsp_free && rsp_grant_vec[bank])) rsp_passed_q[bank] <= '0;
        else if (rsp_free && rsp_grant_vec != '0) rsp_passed_q[bank] <= rsp_passed_q[bank] + 1'b1;
        if (!snp_request[bank] || (snp_free && snp_grant_vec[bank])) snp_passed_q[bank] <= '0;
        else if (snp_free && snp_grant_vec != '0) snp_passed_q[bank] <= snp_passed_q[bank] + 1'b1;
      end
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_arbiter
    a_rsp_request_held :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rsp_request[bank] && !(rsp_free && rsp_grant_vec[bank]) |=> rsp_request[bank]);
    a_snp_request_held :
    assert property (@(posedge clk) disable iff (!rst_n)
                     snp_request[bank] && !(snp_free && snp_grant_vec[bank]) |=> snp_request[bank]);
    a_rsp_grant_bound :
    assert property (@(posedge clk) disable iff (!rst_n) int'(rsp_passed_q[bank]) < NUM_BANKS)
    else $error("ingress egress: bank %0d passed over for responses too often", bank);
    a_snp_grant_bound :
    assert property (@(posedge clk) disable iff (!rst_n) int'(snp_passed_q[bank]) < NUM_BANKS)
    else $error("ingress egress: bank %0d passed over for snoops too often", bank);
  end

endmodule

bind bt_ingress_egress bt_ingress_egress_checker u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .msg_valid    (msg_valid),
    .msg          (msg),
    .msg_ready    (msg_ready),
    .rsp_valid    (rsp_valid),
    .rsp_ready    (rsp_ready),
    .rsp_opcode   (rsp_opcode),
    .rsp_id       (rsp_id),
    .rsp_data     (rsp_data),
    .rsp_last     (rsp_last),
    .snp_valid    (snp_valid),
    .snp_ready    (snp_ready),
    .snp_id       (snp_id),
    .snp_addr     (snp_addr),
    .rsp_bank_q   (rsp_bank_q),
    .snp_bank_q   (snp_bank_q),
    .rsp_request  (rsp_request),
    .rsp_grant_vec(rsp_grant_vec),
    .rsp_free     (rsp_free),
    .snp_request  (snp_request),
    .snp_grant_vec(snp_grant_vec),
    .snp_free     (snp_free)
);

`endif
