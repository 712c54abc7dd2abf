// Properties of the power-down handshake and the step interface of bt_pwr.
`ifndef SYNTHESIS

module bt_pwr_checker
  import bt_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            pwr_req,
    input logic                                            pwr_accept,
    input logic                                            pwr_deny,
    input logic                                            quiesce_req,
    input logic [           NUM_BANKS-1:0]                 restore_busy,
    input logic [           NUM_BANKS-1:0]                 step_valid,
    input logic [           NUM_BANKS-1:0]                 step_ready,
    input logic [           NUM_BANKS-1:0][SRAM_PAIRS-1:0] pair_off_req,
    input logic [NUM_BANKS*SRAM_PAIRS-1:0]                 sram_pair_pwr_en,
    input logic [NUM_BANKS*SRAM_PAIRS-1:0]                 pair_status,
    input logic [           NUM_BANKS-1:0]                 pair_moving
);

  a_accept_or_deny :
  assert property (@(posedge clk) disable iff (!rst_n) !(pwr_accept && pwr_deny));

  a_answer_ends :
  assert property (@(posedge clk) disable iff (!rst_n) !pwr_req |=> !pwr_accept && !pwr_deny);

  a_accept_held :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_accept && pwr_req |=> pwr_accept);

  a_deny_held :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_deny && pwr_req |=> pwr_deny);

  // The banks are quiesced for as long as the L2 may lose power.
  a_accept_quiesced :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_accept |-> quiesce_req);

  a_accept_after_wake :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_accept |-> restore_busy == '0);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_step_held :
    assert property (@(posedge clk) disable iff (!rst_n) step_valid[b] && !step_ready[b] |=>
                     step_valid[b]);

    for (genvar p = 0; p < SRAM_PAIRS; p++) begin : g_pair
      // A pair is off only after it left allocation and was drained.
      a_off_requested :
      assert property (@(posedge clk) disable iff (!rst_n) !sram_pair_pwr_en[b*SRAM_PAIRS+p] |->
                       pair_off_req[b][p]);

      a_status_off :
      assert property (@(posedge clk) disable iff (!rst_n) pair_status[b*SRAM_PAIRS+p] |->
                       !sram_pair_pwr_en[b*SRAM_PAIRS+p] || pair_off_req[b][p]);

      // With no transition in progress, enable and allocation follow the status bit alone.
      a_rest_agrees :
      assert property (@(posedge clk) disable iff (!rst_n) !pair_moving[b] |->
                       sram_pair_pwr_en[b*SRAM_PAIRS+p] == !pair_status[b*SRAM_PAIRS+p] &&
                       pair_off_req[b][p] == pair_status[b*SRAM_PAIRS+p])
      else
        $error(
            "pwr: bank %0d pair %0d at rest with enable %0d, off request %0d, status %0d",
            b,
            p,
            sram_pair_pwr_en[b*SRAM_PAIRS+p],
            pair_off_req[b][p],
            pair_status[b*SRAM_PAIRS+p]
        );
    end
  end

endmodule

`endif
