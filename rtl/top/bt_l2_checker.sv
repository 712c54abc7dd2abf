// Top-level input and tie-off properties of bt_l2.
`ifndef SYNTHESIS

module bt_l2_checker
  import bt_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         l2_ready,
    input logic         [NUM_CORES-1:0]                 core_req_ready,
    input logic         [NUM_CORES-1:0]                 core_snprsp_ready,
    input logic                                         pready,
    input logic                                         m_axi_bready,
    input logic                                         m_axi_rready,
    input logic                                         psel,
    input logic         [          2:0]                 pprot,
    input logic                                         pwr_req,
    input logic                                         pwr_accept,
    input logic                                         pwr_deny,
    input logic         [NUM_BANKS-1:0]                 event_valid,
    input place_event_t [NUM_BANKS-1:0]                 event_data,
    input logic         [NUM_BANKS-1:0]                 bank_idle,
    input logic         [NUM_BANKS-1:0]                 quiesced,
    input logic         [NUM_BANKS-1:0]                 op_ready,
    input logic         [NUM_BANKS-1:0]                 op_done,
    input logic         [NUM_BANKS-1:0][SRAM_PAIRS-1:0] pair_busy
);

  // READIES IN RESET
  // Not disabled by the reset, so that its first cycle is checked too.
  a_core_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> core_req_ready == '0 && core_snprsp_ready == '0);

  a_status_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !l2_ready && !pready);

  a_axi_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_bready && !m_axi_rready);

  // INPUTS AND ANSWERS
  a_pprot_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel |-> !$isunknown(pprot));

  // The L2 may lose power only with every bank quiesced.
  a_accept_quiesced :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_accept |-> &quiesced);

  // In the first cycle after a reset the previous cycle shows the state from before the reset,
  // so properties that look back also require rst_n in the previous cycle.
  a_answer_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) (pwr_accept || pwr_deny) && $past(
      rst_n
  ) |-> $past(
      pwr_req
  ));

  // Bank outputs toward the predictor, power and maintenance sequencers are read by nobody
  // yet, so they are at least checked to be known.
  a_bank_status_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {event_valid, bank_idle, quiesced, op_ready, op_done, pair_busy}
  ));

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    a_event_known :
    assert property (@(posedge clk) disable iff (!rst_n) event_valid[bank] |-> !$isunknown(
        event_data[bank]
    ));
  end

endmodule

bind bt_l2 bt_l2_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .l2_ready(l2_ready),
    .core_req_ready(core_req_ready),
    .core_snprsp_ready(core_snprsp_ready),
    .pready(pready),
    .m_axi_bready(m_axi_bready),
    .m_axi_rready(m_axi_rready),
    .psel(psel),
    .pprot(pprot),
    .pwr_req(pwr_req),
    .pwr_accept(pwr_accept),
    .pwr_deny(pwr_deny),
    .event_valid({
      place_if[3].event_valid,
      place_if[2].event_valid,
      place_if[1].event_valid,
      place_if[0].event_valid
    }),
    .event_data({
      place_if[3].event_data, place_if[2].event_data, place_if[1].event_data, place_if[0].event_data
    }),
    .bank_idle({
      pwr_if[3].bank_idle, pwr_if[2].bank_idle, pwr_if[1].bank_idle, pwr_if[0].bank_idle
    }),
    .quiesced({pwr_if[3].quiesced, pwr_if[2].quiesced, pwr_if[1].quiesced, pwr_if[0].quiesced}),
    .op_ready({
      maint_if[3].op_ready, maint_if[2].op_ready, maint_if[1].op_ready, maint_if[0].op_ready
    }),
    .op_done({maint_if[3].op_done, maint_if[2].op_done, maint_if[1].op_done, maint_if[0].op_done}),
    .pair_busy({pwr_if[3].pair_busy, pwr_if[2].pair_busy, pwr_if[1].pair_busy, pwr_if[0].pair_busy})
);

`endif
