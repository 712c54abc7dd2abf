// Binds the power sequencer checkers.
`ifndef SYNTHESIS

bind bt_pwr bt_pwr_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .pwr_req(pwr_req),
    .pwr_accept(pwr_accept),
    .pwr_deny(pwr_deny),
    .quiesce_req(quiesce_req),
    .restore_busy(restore_busy),
    .step_valid({
      pwr_if[3].step_valid, pwr_if[2].step_valid, pwr_if[1].step_valid, pwr_if[0].step_valid
    }),
    .step_ready({
      pwr_if[3].step_ready, pwr_if[2].step_ready, pwr_if[1].step_ready, pwr_if[0].step_ready
    }),
    .pair_off_req({
      pwr_if[3].pair_off_req, pwr_if[2].pair_off_req, pwr_if[1].pair_off_req, pwr_if[0].pair_off_req
    }),
    .sram_pair_pwr_en(sram_pair_pwr_en),
    .pair_status(pair_status),
    .pair_moving(pair_moving)
);

bind bt_pwr_shadow bt_pwr_shadow_checker u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (in_valid),
    .in_ready     (in_ready),
    .out_valid    (out_valid),
    .out_status   (out_status),
    .decode_errors(decode_errors),
    .rd_valid     (rd_valid),
    .read_valid   (read_valid),
    .load_valid   (load_valid),
    .load_ready   (load_ready),
    .tag_rd_valid (tag_rd_valid),
    .tag_rd_ready (tag_rd_ready),
    .tag_wr_valid (tag_wr_valid),
    .tag_wr_ready (tag_wr_ready),
    .restore_busy (restore_busy),
    .sealed       (sealed)
);

`endif
