// Binds the migration engine checker.
`ifndef SYNTHESIS
bind bt_migrate bt_migrate_checker #(
    .SET_W   (SET_W),
    .BUFFER_W(BUFFER_W)
) u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .req_valid     (mig_if.req_valid),
    .req_ready     (mig_if.req_ready),
    .req_demote    (mig_if.req_demote),
    .step_valid    (mig_if.step_valid),
    .step_ready    (mig_if.step_ready),
    .step_kind     (mig_if.step_kind),
    .step_buffer   (mig_if.step_buffer),
    .step_set      (mig_if.step_set),
    .step_data     (mig_if.step_data),
    .done_valid    (mig_if.done_valid),
    .done_buffer   (mig_if.done_buffer),
    .done_result   (mig_if.done_result),
    .rsp_valid     (mig_if.rsp_valid),
    .rsp_buffer    (mig_if.rsp_buffer),
    .released      (mig_if.released),
    .migration     (mig_if.migration),
    .over_threshold(mig_if.over_threshold),
    .alloc         (alloc),
    .free_index    (free_index),
    .phase         (phase_q),
    .set           (set_q),
    .demote        (demote_q),
    .hot_present   (hot_present_q),
    .cold_present  (cold_present_q),
    .cold_valid    (cold_valid_q)
);
`endif
