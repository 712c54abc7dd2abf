// Beat, hold and slot-order rules of a core request port.
`ifndef SYNTHESIS

module bt_ingress_req_port_checker
  import bt_pkg::*;
#(
    parameter int SLOTS = 2
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          req_valid,
    input logic                                          req_ready,
    input logic [       $bits(req_op_e)-1:0]             req_opcode,
    input logic [              REQ_ID_W-1:0]             req_id,
    input logic [                ADDR_W-1:0]             req_addr,
    input logic [                BEAT_W-1:0]             req_data,
    input logic                                          req_last,
    input logic [$clog2(BEATS_PER_LINE)-1:0]             beat_q,
    input logic                                          push,
    input logic                                          full,
    input logic [                 SLOTS-1:0]             slot_valid_q,
    input logic [                 SLOTS-1:0]             head_valid,
    input logic [                 SLOTS-1:0]             head_pop,
    input logic [                 SLOTS-1:0][BANK_W-1:0] head_bank,
    input logic                                          older_q
);

  logic write_back;
  assign write_back = req_opcode == REQ_WRITE_BACK;

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_valid && !req_ready |=> req_valid && $stable(
      req_opcode
  ) && $stable(
      req_id
  ) && $stable(
      req_addr
  ) && $stable(
      req_data
  ) && $stable(
      req_last
  ));

  a_req_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_valid && req_ready |->
                   req_last == (!write_back || int'(beat_q) == BEATS_PER_LINE - 1));

  a_req_beats_same_opcode :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && beat_q != '0 |-> write_back);

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    a_pop_only_sendable :
    assert property (@(posedge clk) disable iff (!rst_n) head_pop[slot] |-> head_valid[slot]);

    a_older_first_per_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
                     head_pop[slot] && slot_valid_q[!slot] && older_q != slot |->
                     head_bank[!slot] != head_bank[slot]);
  end

  a_sendable_slots_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
                   &head_valid |-> head_bank[0] != head_bank[1]);

endmodule

bind bt_ingress_req_port bt_ingress_req_port_checker #(
    .SLOTS(SLOTS)
) u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .req_valid   (req_valid),
    .req_ready   (req_ready),
    .req_opcode  (req_opcode),
    .req_id      (req_id),
    .req_addr    (req_addr),
    .req_data    (req_data),
    .req_last    (req_last),
    .beat_q      (beat_q),
    .push        (push),
    .full        (full),
    .slot_valid_q(slot_valid_q),
    .head_valid  (head_valid),
    .head_pop    (head_pop),
    .head_bank   (head_bank),
    .older_q     (older_q)
);

`endif
