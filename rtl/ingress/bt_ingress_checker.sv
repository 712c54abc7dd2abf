// Credit, crossbar, prefetch and snoop-response handshake properties of the ingress.
`ifndef SYNTHESIS

module bt_ingress_checker
  import bt_pkg::*;
#(
    parameter int CREDIT_W = 3,
    parameter int SLOTS = 2
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic     [NUM_BANKS-1:0]                              bank_ready,
    input logic     [NUM_CORES-1:0]                              core_req_ready,
    input logic     [NUM_CORES-1:0]                              core_snprsp_ready,
    input logic     [NUM_CORES-1:0][NUM_BANKS-1:0][CREDIT_W-1:0] credit_q,
    input logic     [NUM_BANKS-1:0][NUM_CORES-1:0]               send,
    input logic     [NUM_BANKS-1:0][NUM_CORES-1:0]               prefetch_send,
    input logic     [NUM_CORES-1:0]                              offer_valid,
    input logic                                                  prefetch_en,
    input logic     [NUM_CORES-1:0]                              prefetch_issued,
    input logic     [NUM_CORES-1:0]                              prefetch_dropped,
    input logic     [NUM_BANKS-1:0][NUM_CORES-1:0]               credit_return,
    input logic     [NUM_CORES-1:0][    SLOTS-1:0]               head_pop,
    input logic     [NUM_BANKS-1:0]                              srsp_valid_q,
    input snp_rsp_t [NUM_BANKS-1:0]                              srsp_q,
    input logic     [NUM_BANKS-1:0]                              srsp_ready
);

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      a_credit_in_range :
      assert property (@(posedge clk) disable iff (!rst_n)
                       int'(credit_q[core][bank]) <= INPUT_QUEUE_DEPTH);

      a_no_credit_underflow :
      assert property (@(posedge clk) disable iff (!rst_n)
                       send[bank][core] |-> credit_q[core][bank] != '0);

      a_prefetch_leaves_a_credit :
      assert property (@(posedge clk) disable iff (!rst_n)
                       prefetch_send[bank][core] |-> int'(credit_q[core][bank]) >= 2);

      a_no_credit_overflow :
      assert property (@(posedge clk) disable iff (!rst_n)
                       credit_return[bank][core] && !send[bank][core] &&
                       !prefetch_send[bank][core] |->
                       int'(credit_q[core][bank]) < INPUT_QUEUE_DEPTH);
    end

    a_one_bank_per_slot :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        {send[3][core], send[2][core], send[1][core], send[0][core]}
    ) == $countones(
        head_pop[core]
    ));

    a_one_prefetch_per_core :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {
          prefetch_send[3][core],
          prefetch_send[2][core],
          prefetch_send[1][core],
          prefetch_send[0][core]
        }
    ));

    a_prefetch_offered :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (prefetch_send[0][core] || prefetch_send[1][core] ||
                      prefetch_send[2][core] || prefetch_send[3][core]) |->
                     offer_valid[core] && prefetch_en);

    // A send and a drop of two streams may fall in one cycle, so only the send is paired.
    a_prefetch_issue_follows_send :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (prefetch_send[0][core] || prefetch_send[1][core] ||
                      prefetch_send[2][core] || prefetch_send[3][core]) |=>
                     prefetch_issued[core]);

    // In the first cycle after a reset the previous cycle shows the state from before the
    // reset, so properties that look back also require rst_n in the previous cycle.
    a_prefetch_drop_while_enabled :
    assert property (@(posedge clk) disable iff (!rst_n) prefetch_dropped[core] && $past(
        rst_n
    ) |-> $past(
        prefetch_en
    ));

    a_prefetch_issue_after_send :
    assert property (@(posedge clk) disable iff (!rst_n) prefetch_issued[core] && $past(
        rst_n
    ) |-> $past(
        prefetch_send[0][core] || prefetch_send[1][core] ||
        prefetch_send[2][core] || prefetch_send[3][core]
    ));

    a_ports_closed_until_ready :
    assert property (@(posedge clk) !(&bank_ready) |-> !core_req_ready[core] &&
                     !core_snprsp_ready[core]);

    // Not disabled by the reset, so that its first cycle is checked too.
    a_ports_closed_in_reset :
    assert property (@(posedge clk) !rst_n |-> !core_req_ready[core] && !core_snprsp_ready[core]);
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_port
    a_send_only_when_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (send[bank] | prefetch_send[bank]) != '0 |-> bank_ready[bank]);

    a_demand_first :
    assert property (@(posedge clk) disable iff (!rst_n)
                     prefetch_send[bank] != '0 |-> send[bank] == '0);

    a_srsp_held :
    assert property (@(posedge clk) disable iff (!rst_n)
                     srsp_valid_q[bank] && !srsp_ready[bank] |=>
                     srsp_valid_q[bank] && $stable(
        srsp_q[bank]
    ));
  end

  a_pop_matches_send :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      head_pop
  ) == $countones(
      {send[0], send[1], send[2], send[3]}
  ));

endmodule

bind bt_ingress bt_ingress_checker #(
    .CREDIT_W(CreditW),
    .SLOTS(Slots)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .bank_ready(bank_ready),
    .core_req_ready(core_req_ready),
    .core_snprsp_ready(core_snprsp_ready),
    .credit_q(credit_q),
    .send(send),
    .prefetch_send(prefetch_send),
    .offer_valid(offer_valid),
    .prefetch_en(prefetch_en),
    .prefetch_issued(prefetch_issued),
    .prefetch_dropped(prefetch_dropped),
    .credit_return(credit_return),
    .head_pop(head_pop),
    .srsp_valid_q(srsp_valid_q),
    .srsp_q(srsp_q),
    .srsp_ready({
      port_if[3].srsp_ready, port_if[2].srsp_ready, port_if[1].srsp_ready, port_if[0].srsp_ready
    })
);

`endif
