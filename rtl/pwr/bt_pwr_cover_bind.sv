// Binds the cover points of the power sequencer.
`ifndef SYNTHESIS
bind bt_pwr bt_pwr_cover u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .idle       (state_q == PWR_IDLE),
    .deny       (state_q == PWR_DENY),
    .quiesce    (state_q == PWR_QUIESCE),
    .drain_start(state_q == PWR_DRAIN_START),
    .drain      (state_q == PWR_DRAIN),
    .checkpoint (state_q == PWR_CHECKPOINT),
    .accept     (state_q == PWR_ACCEPT),
    .abort      (state_q == PWR_ABORT)
);

bind bt_pwr_pair bt_pwr_pair_cover u_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .drain_wait(state_q == PAIR_OFF_DRAIN_WAIT),
    .off_job   (state_q == PAIR_OFF_JOB),
    .off_run   (state_q == PAIR_OFF_RUN),
    .on_job    (state_q == PAIR_ON_JOB),
    .on_run    (state_q == PAIR_ON_RUN),
    .busy      (pair_busy[pair_q])
);

bind bt_pwr_shadow bt_pwr_shadow_cover u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .wake_decide  (state_q == SH_WAKE_DECIDE),
    .restore      (state_q == SH_RESTORE),
    .validity     (state_q == SH_VALIDITY),
    .checkpoint   (state_q == SH_CHECKPOINT),
    .finish       (state_q == SH_FINISH),
    .sealed       (state_q == SH_SEALED),
    .failed       (state_q == SH_FAILED),
    .drain        (state_q == SH_DRAIN),
    .ready        (state_q == SH_READY),
    .restore_error(restore_error)
);

bind bt_pwr_gate bt_pwr_gate_cover u_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .gate_en (gate_en),
    .wake    (wake),
    .clock_en(clock_en)
);
`endif
