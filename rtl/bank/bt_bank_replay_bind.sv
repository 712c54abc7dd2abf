// Binds the replay order checker into every replay buffer.
`ifndef SYNTHESIS
bind bt_bank_replay bt_bank_replay_checker u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .entry_valid(entry_valid),
    .entry_awake(entry_awake),
    .inflight   (inflight),
    .older      (older),
    .pick_valid (pick_valid),
    .pick_index (pick_index),
    .pick_take  (pick_take)
);
`endif
