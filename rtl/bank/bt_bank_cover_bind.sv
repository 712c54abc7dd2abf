// Binds the cover points into every bank.
`ifndef SYNTHESIS
bind bt_bank bt_bank_cover u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .mshr        (mshr),
    .backinv     (backinv),
    .evict_valid (evict_valid),
    .await_valid (await_valid),
    .replay_valid(replay_valid),
    .walking     (walking),
    .bank_ready  (bank_ready)
);

bind bt_bank_decision bt_bank_decision_cover #(
    .SETS(SETS)
) u_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .pass            (pass),
    .commit          (d_commit),
    .l2_hit          (u_decide.l2_hit),
    .hit_mram        (u_decide.hit_mram),
    .mshr_cmd        (d_mshr_cmd),
    .match_entry     (u_decide.match_entry),
    .current         (u_decide.current),
    .hit_current_way (u_decide.l2_hit && u_decide.hit_way == u_decide.current.way),
    .hit_dirty       (u_decide.row_state[u_decide.hit_way].dirty),
    .egress_first    (d_egress_first),
    .sf_valid        (sf_valid),
    .sf_exclusive    (sf_exclusive),
    .sf_presence     (sf_presence),
    .sf_tag          (sf_tag),
    .new_sf_valid    (d_sf_valid),
    .new_sf_exclusive(d_sf_exclusive),
    .new_sf_presence (d_sf_presence),
    .new_sf_tag      (d_sf_tag),
    .sf_victim_way   (sf_victim_way),
    .backinv_alloc   (d_backinv_alloc),
    .backinv_done    (d_backinv_done)
);
`endif
