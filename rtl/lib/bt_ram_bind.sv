// Binds the address checkers into every RAM wrapper instance.
bind bt_ram_sp bt_ram_addr_checker #(
    .DEPTH(DEPTH)
) u_addr_checker (
    .clk (clk),
    .en  (en_i),
    .addr(addr_i)
);

bind bt_ram_1r1w bt_ram_addr_checker #(
    .DEPTH(DEPTH)
) u_rd_addr_checker (
    .clk (clk),
    .en  (rd_en_i),
    .addr(rd_addr_i)
);

bind bt_ram_1r1w bt_ram_addr_checker #(
    .DEPTH(DEPTH)
) u_wr_addr_checker (
    .clk (clk),
    .en  (wr_en_i),
    .addr(wr_addr_i)
);
