// Binds the cover points of the maintenance sequencer.
`ifndef SYNTHESIS
bind bt_maint bt_maint_cover u_cover (
    .clk   (clk),
    .rst_n (rst_n),
    .cmd   (cmd),
    .accept(accept),
    .done  (done)
);
`endif
