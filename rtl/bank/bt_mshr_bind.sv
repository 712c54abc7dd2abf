// Binds the read hazard checker into every MSHR file.
`ifndef SYNTHESIS
bind bt_mshr bt_mshr_checker u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .entry       (entry),
    .evict_valid (evict_valid),
    .evict_line  (evict_line),
    .await_valid (await_valid),
    .await_line  (await_line),
    .read_hazard (read_hazard),
    .read_valid  (read_valid),
    .read_refetch(read_refetch),
    .read_index  (read_index)
);
`endif
