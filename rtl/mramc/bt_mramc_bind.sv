// Binds the MRAM controller checkers.
`ifndef SYNTHESIS
bind bt_mramc bt_mramc_checker #(
    .SET_W  (SET_W),
    .ENTRIES(ENTRIES),
    .SLOTS  (SLOTS),
    .SPACE_W(SPACE_W),
    .TAG_W  (TAG_W)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .rd_valid        (mram_if.rd_valid),
    .rd_space        (mram_if.rd_space),
    .rd_set          (mram_if.rd_set),
    .rd_way          (mram_if.rd_way),
    .rd_tag          (mram_if.rd_tag),
    .wr_set          (mram_if.wr_set),
    .wr_way          (mram_if.wr_way),
    .wr_data         (mram_if.wr_data),
    .rsp_tag         (mram_if.rsp_tag),
    .rsp_data        (mram_if.rsp_data),
    .retire_data     (mram_if.retire_data),
    .wr_valid        (mram_if.wr_valid),
    .wr_space        (mram_if.wr_space),
    .rsp_valid       (mram_if.rsp_valid),
    .rsp_status      (mram_if.rsp_status),
    .occupancy       (mram_if.occupancy),
    .retire_valid    (mram_if.retire_valid),
    .retire_ready    (mram_if.retire_ready),
    .retire_set      (mram_if.retire_set),
    .retire_way      (mram_if.retire_way),
    .rd_space_q      (rd_space_q),
    .rd_in_valid_q   (rd_in_valid_q),
    .new_slot_found  (new_slot_found),
    .wr_alloc        (wr_alloc),
    .alloc_found     (alloc_found),
    .rsp_slot        (rsp_slot),
    .slot_valid_q    (slot_valid_q),
    .dec_in_valid    (dec_in_valid),
    .dec_in_ready    (dec_in_ready),
    .dec_in_tag      (dec_in_tag),
    .dec_out_valid   (dec_out_valid),
    .dec_out_status  (dec_out_status),
    .dec_out_errors  (dec_out_errors),
    .wq_valid_q      (wq_valid_q),
    .wq_set_q        (wq_set_q),
    .wq_way_q        (wq_way_q),
    .sub_return_valid(sub_return_valid),
    .wq_state_q      (wq_state_q),
    .wq_restart_q    (wq_restart_q),
    .wr_in_valid_q   (wr_in_valid_q),
    .wr_hit          (wr_hit),
    .alloc_entry     (alloc_entry),
    .retire_fire     (retire_fire),
    .retire_entry_q  (retire_entry_q),
    .sub_start       (sub_start),
    .sub_head_entry  (sub_head_entry),
    .sub_active_entry(sub_active_entry),
    .sub_finish      (sub_finish),
    .sub_finish_kind (sub_finish_kind),
    .sub_queue_pop   (sub_queue_pop)
);

bind bt_mramc_subarray bt_mramc_subarray_checker u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .cmd_valid      (cmd_valid),
    .macro_busy     (macro_busy),
    .macro_rd_valid (macro_rd_valid),
    .macro_wr_done  (macro_wr_done),
    .inflight_empty (inflight_empty),
    .read_issue_i   (read_issue_i),
    .compare_issue  (compare_issue),
    .write_issue    (write_issue),
    .write_waiting  (state_q == ENGINE_WRITE_WAIT),
    .write_urgent   (write_urgent),
    .reads_waiting_i(reads_waiting_i)
);

bind bt_mramc_fifo bt_mramc_fifo_checker u_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .push_i (push_i),
    .pop_i  (pop_i),
    .empty_o(empty_o),
    .full_o (count_q == ($clog2(DEPTH) + 1)'(unsigned'(DEPTH)))
);

// SUB-ARRAY WRITE PROPERTIES
bind bt_mramc_subarray bt_mramc_subarray_write_checker #(
    .ENTRY_W(ENTRY_W)
) u_write_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .start_o      (start_o),
    .finish_o     (finish_o),
    .finish_kind_o(finish_kind_o),
    .write_issue  (write_issue),
    .skip_o       (skip_o),
    .restart_i    (restart_i),
    .verify_fail_o(verify_fail_o)
);

`endif
