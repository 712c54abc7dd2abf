// Binds the event queue checker into every bank's placement table.
`ifndef SYNTHESIS
bind bt_bank_place bt_bank_place_checker #(
    .COUNT_W($bits(count))
) u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .drop_push (drop_push),
    .event_push(event_push),
    .pop       (pop),
    .count     (count)
);
`endif
