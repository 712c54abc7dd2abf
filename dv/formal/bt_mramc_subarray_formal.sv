// Write-once and write-bound proof of the MRAM sub-array engine bt_mramc_subarray.
module bt_mramc_subarray_formal
  import bt_pkg::*;
  import bt_mramc_pkg::*;
(
    input logic       clk,
    input logic       read_issue,
    input logic [1:0] read_row,
    input logic [3:0] read_slot,
    input logic       reads_waiting,
    input logic [4:0] ahead_load,
    input logic       head_valid,
    input logic [3:0] head_entry,
    input logic [1:0] head_row,
    input logic       head_full,
    input logic       restart,
    input logic [2:0] retry_limit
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
  logic [3:0] active_entry;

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
      .active_entry_o (active_entry),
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
  logic       wrote_q;  // any array write in this attempt
  logic       unverified_q;  // the last write has not failed its verify
  logic       restarted_q;
  logic       failed_q;
  logic [3:0] entry_q;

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
      entry_q      <= head_entry;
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

`ifdef WRITE_BOUND_ONLY
  // WRITE BOUND INVARIANT
  // remaining is an upper bound on the cycles to the finish of an undisturbed attempt, and it
  // falls by at least one every cycle. An aged command lets the reads counted ahead of it go
  // first, two cycles each, and one cycle of read gap. A young one becomes aged after
  // WRITE_WAIT_LIMIT cycles at most. A compare read returns after 13 cycles and a write after
  // 41. The macro pipeline and the in-flight FIFO are tied to a copy of the compare reads, so
  // the compare return is known to be the one the engine waits for.
  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_COMPARE_ISSUE = 3'd1;
  localparam logic [2:0] STATE_COMPARE_WAIT = 3'd2;
  localparam logic [2:0] STATE_WRITE_ISSUE = 3'd3;
  localparam logic [2:0] STATE_WRITE_WAIT = 3'd4;
  localparam int READ_LATENCY = 13;
  localparam int ISSUE_MAX = WRITE_WAIT_LIMIT + 2 * SLOTS + 1;

  logic [2:0] engine_state;
  logic [4:0] write_age;
  logic [5:0] write_count;
  logic write_done;
  logic read_gap;
  logic [READ_LATENCY-1:0] read_pipe;
  logic [READ_LATENCY-1:0] compare_pipe_q;
  logic issuing;
  int unsigned issue_wait;
  int unsigned compare_left;
  int unsigned remaining;
  logic pipe_ok;
  int unsigned reads_in_pipe;
  logic [7:0] compare_order;  // compare flag of each read in the pipe, oldest first

  assign engine_state = u_subarray.state_q;
  assign write_age = u_subarray.write_age_q;
  assign write_count = u_subarray.u_macro.write_count_q;
  assign write_done = u_subarray.u_macro.wr_done_o;
  assign read_gap = u_subarray.u_macro.read_gap_q;
  assign read_pipe = u_subarray.u_macro.read_valid_q;
  assign issuing = engine_state == STATE_COMPARE_ISSUE || engine_state == STATE_WRITE_ISSUE;

  always_ff @(posedge clk) begin
    if (!rst_n) compare_pipe_q <= '0;
    else compare_pipe_q <= {compare_pipe_q[READ_LATENCY-2:0], u_subarray.compare_issue};
  end

  always_comb begin
    issue_wait = urgent ? 2 * 32'(ahead_q) + 32'(read_gap)
        : 32'(WRITE_WAIT_LIMIT) - 32'(write_age) + 2 * SLOTS + 1;
    compare_left = 0;
    for (int i = 0; i < READ_LATENCY; i++) begin
      if (compare_pipe_q[i]) compare_left = READ_LATENCY - 1 - i;
    end
    case (engine_state)
      STATE_COMPARE_ISSUE: remaining = issue_wait + 1 + READ_LATENCY + ISSUE_MAX + 41;
      STATE_COMPARE_WAIT: remaining = compare_left + 1 + ISSUE_MAX + 41;
      STATE_WRITE_ISSUE: remaining = issue_wait + 41;
      STATE_WRITE_WAIT: remaining = 32'(write_count);
      default: remaining = 0;
    endcase

    // pipeline and FIFO agree
    pipe_ok = read_pipe[0] == read_gap && (compare_pipe_q & ~read_pipe) == '0;
    for (int i = 0; i + 1 < READ_LATENCY; i++) begin
      if (read_pipe[i] && read_pipe[i+1]) pipe_ok = 1'b0;
    end
    reads_in_pipe = 0;
    compare_order = '0;
    for (int i = READ_LATENCY - 1; i >= 0; i--) begin
      if (read_pipe[i]) begin
        compare_order[reads_in_pipe[2:0]] = compare_pipe_q[i];
        reads_in_pipe = reads_in_pipe + 1;
      end
    end
    if (32'(u_subarray.u_inflight.count_q) != reads_in_pipe) pipe_ok = 1'b0;
    for (int k = 0; k < 8; k++) begin
      if (k < reads_in_pipe && u_subarray.u_inflight.storage_q[3'(u_subarray.u_inflight.read_ptr_q
              + 3'(k))][4] != compare_order[k]) begin
        pipe_ok = 1'b0;
      end
    end
    if (u_subarray.u_inflight.write_ptr_q != 3'(u_subarray.u_inflight.read_ptr_q
            + 3'(u_subarray.u_inflight.count_q))) begin
      pipe_ok = 1'b0;
    end
  end
`endif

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
      assert (!(active_q && !restarted_q && !failed_q) || 32'(age_q) + remaining <= WRITE_BOUND);
      assert (active_q == (engine_state != STATE_IDLE));
      // the finishing entry is the one that started
      assert (!active_q || active_entry == entry_q);
      assert (ahead_q <= 5'(SLOTS));
      assert (write_age <= 5'(WRITE_WAIT_LIMIT));
      assert (issuing || write_age == '0);
      assert (!issuing || (write_count == '0 && !write_done));
      assert ((engine_state == STATE_WRITE_WAIT) == (write_count != '0 || write_done));
      assert (!write_done || write_count == '0);
      assert (write_count <= 6'd40);
      assert (pipe_ok);
      assert ((engine_state == STATE_COMPARE_WAIT) == (compare_pipe_q != '0));
      assert ((compare_pipe_q & (compare_pipe_q - 1'b1)) == '0);
`endif
    end
  end
endmodule
