// Forwarding and restart proof of the MRAM write queue in bt_mramc, on two rows.
module bt_mramc_queue_formal
  import bt_pkg::*;
  import bt_mramc_pkg::*;
(
    input logic       clk,
    input logic       rd_valid,
    input logic [1:0] rd_key,
    input logic       wr_valid,
    input logic [1:0] wr_key,
    input logic       wr_bit,
    input logic       wr_full,
    input logic       retire_ready,
    input logic [2:0] retry_limit,
    input logic [4:0] threshold
);

  localparam int SETS = 8;
  localparam int SET_W = 3;
  localparam int ENTRIES = MRAM_WQ_ENTRIES;

  // RESET
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  // UNIT
  // Keys 0 and 1 are way 0 of sets 0 and 4, two rows of sub-array 0, and the contract keeps to
  // them, so the queue holds at most two entries. Keys 2 and 3 would be two rows of sub-array 1,
  // which took the proof past its time. Data bits travel through the queue side by side under
  // the same controls, so bit 0 stands for all of them, and the other bits are held at zero.
  function automatic logic [SET_W-1:0] set_of(input logic [1:0] key);
    return {key[0], 1'b0, key[1]};
  endfunction

  bt_mram_if #(
      .SET_W(SET_W),
      .TAG_W(6)
  ) mram_if ();

  assign mram_if.rd_valid = rd_valid;
  assign mram_if.rd_set = set_of(rd_key);
  assign mram_if.rd_way = '0;
  assign mram_if.rd_tag = '0;
  assign mram_if.wr_valid = wr_valid;
  assign mram_if.wr_set = set_of(wr_key);
  assign mram_if.wr_way = '0;
  assign mram_if.wr_data = LINE_W'(wr_bit);
  assign mram_if.wr_full = wr_full;
  assign mram_if.retire_ready = retire_ready;
  assign mram_if.threshold = threshold;
  assign mram_if.retry_limit = retry_limit;

  bt_mramc #(
      .BANK (0),
      .SETS (SETS),
      .TAG_W(6)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .mram_if            (mram_if.ctrl),
      .evt_write_o        (),
      .evt_skip_o         (),
      .evt_verify_fail_o  (),
      .evt_retire_o       (),
      .evt_forward_o      (),
      .evt_corrected_o    (),
      .evt_uncorrectable_o(),
      .evt_read_o         ()
  );

  // CONTRACT
  // Only keys 0 and 1 are used. The bank pushes only into space. The free read side issues
  // only to a free macro and only a read it counts as waiting, as bt_mramc_read does.
  always_comb begin
    assume (!rd_key[1] && !wr_key[1]);
    assume (!rd_valid || mram_if.rd_space != '0);
    assume (!wr_valid || mram_if.wr_space != '0);
    for (int s = 0; s < MRAM_SUBARRAYS; s++) begin
      assume (!u_dut.sub_read_issue[s] || (u_dut.sub_reads_waiting[s] && !u_dut.sub_busy[s]));
    end
  end

  // NEWEST LINE OF EACH ROW
  logic [3:0] newest_q;
  logic       expect_accept_q;  // bit 0 of the row as the read was accepted
  logic       expect_forward_q;
  logic       check_forward_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_forward_q <= 1'b0;
    end else begin
      if (wr_valid) newest_q[wr_key] <= wr_bit;
      if (rd_valid) expect_accept_q <= newest_q[rd_key];
      expect_forward_q <= expect_accept_q;
      check_forward_q  <= u_dut.line_forward;
    end
  end

  // MERGES INTO ACTIVE ENTRIES
  logic [ENTRIES-1:0] restart_due_q;

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      logic finish;
      logic start;
      finish = 1'b0;
      start  = 1'b0;
      for (int s = 0; s < MRAM_SUBARRAYS; s++) begin
        if (u_dut.sub_finish[s] && u_dut.sub_active_entry[s] == 4'(e)) finish = 1'b1;
        if (u_dut.sub_start[s] && u_dut.sub_head_entry[s] == 4'(e)) start = 1'b1;
      end
      restart_due_q[e] <= rst_n && u_dut.wr_in_valid_q && u_dut.wr_hit[e] && !finish &&
          (u_dut.wq_state_q[e] == ENTRY_ACTIVE || start);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      // a forwarded read returns the entry as it was when the read was accepted
      assert (!check_forward_q || u_dut.forward_row[0] == expect_forward_q);
      // a merge into an active entry, or one that starts in its cycle, marks it for a restart
      for (int e = 0; e < ENTRIES; e++) assert (!restart_due_q[e] || u_dut.wq_restart_q[e]);
      // a restarted entry ends its attempt with a requeue
      for (int s = 0; s < MRAM_SUBARRAYS; s++) begin
        assert (!(u_dut.sub_finish[s] && u_dut.wq_restart_q[u_dut.sub_active_entry[s]]) ||
                u_dut.sub_finish_kind[s] == FINISH_REQUEUE);
      end
    end
  end

endmodule
