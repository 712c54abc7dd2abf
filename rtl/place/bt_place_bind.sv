// Binds the predictor checkers.
`ifndef SYNTHESIS
bind bt_place bt_place_checker u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .bank_valid (bank_valid),
    .bank_ready (bank_ready),
    .bank_event (bank_event),
    .slice_valid(slice_valid),
    .slice_ready(slice_ready)
);

bind bt_place_slice bt_place_slice_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .init(init_q),
    .event_valid(event_valid),
    .event_ready(event_ready),
    .stage_valid({
      issue_q.valid, read_q.valid, accumulate_q.valid, test_q.valid, weigh_q.valid, write_q.valid
    }),
    .applied(advance && write_q.valid),
    .forward_needed(accumulate_q.valid && !accumulate_q.from_ram),
    .forward_found(accumulate_q.window_select != '0),
    .weight_needed(weigh_q.valid && !weigh_q.from_ram),
    .weight_found(weigh_q.weight_select != '0),
    .ram_write(ram_write),
    .ram_read(ram_read),
    .debug_read(debug_read),
    .update_push(update_push),
    .update_full(update_full)
);
`endif
