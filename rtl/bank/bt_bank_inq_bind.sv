// Binds the input queue checker into every bank.
`ifndef SYNTHESIS
bind bt_bank_inq bt_bank_inq_checker #(
    .ROW_W($clog2(ROWS))
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .arrive       (arrive),
    .req          (req),
    .head_valid   (head_valid),
    .head         (head),
    .pop          (pop),
    .ram_read     (ram_read),
    .ram_read_row (ram_read_row),
    .ram_write    (ram_write),
    .ram_write_row(ram_write_row)
);
`endif
