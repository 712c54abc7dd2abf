// Binds the replay order checker into every replay buffer.
`ifndef SYNTHESIS
bind bt_bank_replay bt_bank_replay_checker u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .entry_valid (entry_valid),
    .entry_awake (entry_awake),
    .inflight    (inflight),
    .older       (older),
    .pick_valid  (pick_valid),
    .pick_index  (pick_index),
    .pick_take   (pick_take),
    .pick_req    (pick_req),
    .insert      (insert),
    .insert_index(insert_index),
    .insert_req  (insert_req),
    .entry_line  (entry_line),
    .ram_read    (ram_read),
    .read_pick   (read_pick)
);
`endif
