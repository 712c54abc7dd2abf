// Write-once and write-bound proof of the MRAM sub-array engine bt_mramc_subarray.
module bt_mramc_subarray_formal
  import bt_pkg::*;
  import bt_mramc_pkg::*;
(
    input logic                  clk,
    input logic                  read_issue,
    input logic [           1:0] read_row,
    input logic [           3:0] read_slot,
    input logic                  reads_waiting,
    input logic [           4:0] ahead_load,
    input logic                  head_valid,
    input logic [           3:0] head_entry,
    input logic [           1:0] head_row,
    input logic                  head_full,
    input logic                  restart,
    input logic [           2:0] retry_limit
);

  localparam int SLOTS = 16;
  localparam int WRITE_BOUND = 154;  // 158 less accept, start and hand-over

  // RESET
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  // UNIT
  logic    busy;
  logic    urgent;
  logic    start;
  logic    finish;
  finish_e finish_kind;
  logic    finish_failed;
  logic    write_issue;
  logic    skip;
  logic    verify_fail;
  logic    retire;

  bt_mramc_subarray #(
      .ROWS    (4),
      .INSTANCE(0),
      .ENTRY_W (4),
      .SLOT_W  (4)
  ) u_subarray (
      .clk            (clk),
      .rst_n          (rst_n),
      .read_issue_i   (read_issue),
      .read_row_i     (read_row),
      .read_slot_i    (read_slot),
      .reads_waiting_i(reads_waiting),
      .busy_o         (busy),
      .write_urgent_o (urgent),
      .return_valid_o (),
      .return_slot_o  (),
      .return_data_o  (),
      .head_valid_i   (head_valid),
      .head_entry_i   (head_entry),
      .head_row_i     (head_row),
      .head_data_i    ('0),
      .head_full_i    (head_full),
      .restart_i      (restart),
      .retry_limit_i  (retry_limit),
      .start_o        (start),
      .active_entry_o (),
      .finish_o       (finish),
      .finish_kind_o  (finish_kind),
      .finish_failed_o(finish_failed),
      .write_issue_o  (write_issue),
      .compare_issue_o(),
      .skip_o         (skip),
      .verify_fail_o  (verify_fail),
      .retire_o       (retire)
  );

  // The line data is held at zero. The macro returns free data, so the compare still finds any
  // set of changed words.

  // READ STREAM
  // The read side issues only to a free macro and only a read it counts as waiting. Once the
  // command is aged, exactly the reads counted ahead of it go first, one as soon as the macro
  // is free, as for a read stream aimed at this sub-array alone.
  logic [4:0] ahead_q;

  always_ff @(posedge clk) begin
    if (!rst_n) ahead_q <= '0;
    else if (!urgent) ahead_q <= ahead_load;
    else ahead_q <= ahead_q - 5'(read_issue);
  end

  always_comb begin
    assume (ahead_load <= 5'(SLOTS));
    assume (!read_issue || (reads_waiting && !busy));
    assume (!urgent || reads_waiting == (ahead_q != '0));
    assume (!(urgent && ahead_q != '0 && !busy) || read_issue);
  end

  // ATTEMPT TRACKING
  logic       active_q;
  logic [7:0] age_q;
  logic       wrote_q;       // any array write in this attempt
  logic       unverified_q; // the last write has not failed its verify
  logic       restarted_q;
  logic       failed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      age_q        <= '0;
      wrote_q      <= 1'b0;
      unverified_q <= 1'b0;
      restarted_q  <= 1'b0;
      failed_q     <= 1'b0;
    end else if (start) begin
      active_q     <= 1'b1;
      age_q        <= '0;
      wrote_q      <= 1'b0;
      unverified_q <= 1'b0;
      restarted_q  <= 1'b0;
      failed_q     <= 1'b0;
    end else if (finish) begin
      active_q <= 1'b0;
    end else if (active_q) begin
      if (age_q != 8'hff) age_q <= age_q + 1'b1;
      if (write_issue) wrote_q <= 1'b1;
      if (write_issue) unverified_q <= 1'b1;
      else if (verify_fail) unverified_q <= 1'b0;
      if (restart) restarted_q <= 1'b1;
      if (verify_fail) failed_q <= 1'b1;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
`ifndef WRITE_BOUND_ONLY
      // every started entry finishes exactly once
      assert (!(start && active_q));
      assert (!(finish && !active_q));
      // a write follows only a failed one, and a freed entry ends on a verified write or
      // was skipped unwritten
      assert (!(write_issue && unverified_q));
      assert (!(finish && finish_kind == FINISH_FREE && !restarted_q && !skip)
              || (unverified_q && !verify_fail));
      assert (!(finish && skip) || !wrote_q);
`else
      // a write with no restart or verify failure leaves within the bound
      assert (!(active_q && !restarted_q && !failed_q) || age_q <= 8'(WRITE_BOUND));
`endif
    end
  end

endmodule
