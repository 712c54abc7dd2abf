// Binds the cover points of the migration engine.
`ifndef SYNTHESIS
bind bt_migrate bt_migrate_cover #(
    .BUFFER_W(BUFFER_W)
) u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .done_valid    (mig_if.done_valid),
    .done_buffer   (mig_if.done_buffer),
    .done_result   (mig_if.done_result),
    .over_threshold(mig_if.over_threshold),
    .phase         (phase_q),
    .demote        (demote_q),
    .offered       (offered),
    .backoff       (backoff_q)
);
`endif
