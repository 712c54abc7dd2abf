// Binds the cover points of the MRAM controller.
`ifndef SYNTHESIS
bind bt_mramc bt_mramc_cover #(
    .SPACE_W(SPACE_W)
) u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .occupancy     (mram_if.occupancy),
    .rd_space      (mram_if.rd_space),
    .over_threshold(mram_if.over_threshold),
    .skip          (evt_skip_o),
    .verify_fail   (evt_verify_fail_o),
    .retire        (evt_retire_o),
    .forward       (evt_forward_o)
);
`endif
