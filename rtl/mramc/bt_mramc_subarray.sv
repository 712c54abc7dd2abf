// One MRAM data sub-array with its read tracking and write, compare and verify engine.
module bt_mramc_subarray
  import bt_pkg::*;
  import bt_mramc_pkg::*;
#(
    parameter int ROWS = 3072,
    parameter int ENTRY_W = 4,
    parameter int SLOT_W = 4
) (
    input logic       clk,
    input logic       rst_n,
    input logic [5:0] instance_id,  // MRAM model number

    // user reads
    input  logic                    read_issue_i,
    input  logic [$clog2(ROWS)-1:0] read_row_i,
    input  logic [      SLOT_W-1:0] read_slot_i,
    input  logic                    reads_waiting_i,
    output logic                    busy_o,
    output logic                    write_urgent_o,
    output logic                    return_valid_o,
    output logic [      SLOT_W-1:0] return_slot_o,
    output logic [  MRAM_ROW_W-1:0] return_data_o,

    // write-queue head and the active entry
    input  logic                       head_valid_i,
    input  logic    [     ENTRY_W-1:0] head_entry_i,
    input  logic    [$clog2(ROWS)-1:0] head_row_i,
    input  logic    [  MRAM_ROW_W-1:0] head_data_i,      // the cycle after the start
    input  logic                       head_full_i,
    input  logic                       restart_i,
    input  logic    [             2:0] retry_limit_i,
    output logic                       idle_o,
    output logic                       start_o,
    output logic    [     ENTRY_W-1:0] active_entry_o,
    output logic                       finish_o,
    output finish_e                    finish_kind_o,
    output logic                       finish_failed_o,

    // events
    output logic write_issue_o,
    output logic compare_issue_o,
    output logic skip_o,
    output logic verify_fail_o,
    output logic retire_o
);

  localparam int ROW_W = $clog2(ROWS);
  localparam int INFLIGHT_DEPTH = 8;  // reads in the macro pipeline, 13 / 2 rounded up
  localparam logic [MRAM_WEN_W-1:0] ALL_WORDS = '1;
  localparam int AGE_W = $clog2(WRITE_WAIT_LIMIT + 1);

  typedef enum logic [2:0] {
    ENGINE_IDLE          = 3'd0,
    ENGINE_COMPARE_ISSUE = 3'd1,
    ENGINE_COMPARE_WAIT  = 3'd2,
    ENGINE_WRITE_ISSUE   = 3'd3,
    ENGINE_WRITE_WAIT    = 3'd4
  } engine_state_e;

  // MACRO PORT
  logic                           cmd_valid;
  logic                           cmd_write;
  logic          [     ROW_W-1:0] cmd_row;
  logic                           macro_busy;
  logic                           macro_rd_valid;
  logic          [MRAM_ROW_W-1:0] macro_rd_data;
  logic                           macro_wr_done;
  logic                           macro_wr_fail;

  engine_state_e                  state_q;
  logic          [   ENTRY_W-1:0] active_entry_q;
  logic          [     ROW_W-1:0] active_row_q;
  logic          [MRAM_ROW_W-1:0] active_data_q;
  logic                           load_q;  // head_data_i holds the line started last cycle
  logic          [MRAM_ROW_W-1:0] active_data;
  logic          [MRAM_WEN_W-1:0] active_wen_q;
  logic          [           2:0] retries_q;

  logic                           write_class_ok;
  logic                           compare_issue;
  logic                           write_issue;
  logic                           command_waiting;
  logic                           write_urgent;
  logic          [     AGE_W-1:0] write_age_q;

  // WRITE AGE
  // Reads go first while the engine's command is young. Once it has waited WRITE_WAIT_LIMIT
  // cycles the controller lets only the reads queued before that point go ahead of it, so a
  // read stream cannot starve the write queue.
  assign command_waiting = state_q == ENGINE_COMPARE_ISSUE || state_q == ENGINE_WRITE_ISSUE;
  assign write_urgent = write_age_q == AGE_W'(WRITE_WAIT_LIMIT);
  assign write_urgent_o = write_urgent;
  assign write_class_ok = !macro_busy && !reads_waiting_i;
  assign compare_issue = state_q == ENGINE_COMPARE_ISSUE && write_class_ok;
  assign write_issue = state_q == ENGINE_WRITE_ISSUE && write_class_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_age_q <= '0;
    end else if (!command_waiting || compare_issue || write_issue) begin
      write_age_q <= '0;
    end else if (!write_urgent) begin
      write_age_q <= write_age_q + 1'b1;
    end
  end

  assign cmd_valid = read_issue_i || compare_issue || write_issue;
  assign compare_issue_o = compare_issue;
  assign cmd_write = write_issue;
  assign cmd_row   = read_issue_i ? read_row_i : active_row_q;

  bt_mram_macro #(
      .ROWS(ROWS)
  ) u_macro (
      .clk        (clk),
      .rst_n      (rst_n),
      .instance_id(instance_id),
      .cmd_valid_i(cmd_valid),
      .cmd_write_i(cmd_write),
      .cmd_row_i  (cmd_row),
      .cmd_data_i (active_data),
      .cmd_wen_i  (active_wen_q),
      .busy_o     (macro_busy),
      .rd_valid_o (macro_rd_valid),
      .rd_data_o  (macro_rd_data),
      .wr_done_o  (macro_wr_done),
      .wr_fail_o  (macro_wr_fail)
  );

  assign busy_o = macro_busy;

  // READS IN FLIGHT
  // Each entry is {compare read, slot}. The macro returns reads in issue order.
  /* verilator lint_off UNUSEDSIGNAL */
  logic            inflight_empty;  // read by the bound checker only
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SLOT_W:0] inflight_head;
  logic            compare_return;

  bt_mramc_fifo #(
      .DEPTH(INFLIGHT_DEPTH),
      .WIDTH(SLOT_W + 1)
  ) u_inflight (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (read_issue_i || compare_issue),
      .push_data_i({compare_issue, read_slot_i}),
      .pop_i      (macro_rd_valid),
      .empty_o    (inflight_empty),
      .head_o     (inflight_head)
  );

  assign return_valid_o = macro_rd_valid && !inflight_head[SLOT_W];
  assign return_slot_o  = inflight_head[SLOT_W-1:0];
  assign return_data_o  = macro_rd_data;
  assign compare_return = macro_rd_valid && inflight_head[SLOT_W];

  // COMPARE BEFORE WRITE
  // Raw words are compared, so a stored error in a word is rewritten whenever it differs.
  logic [WORDS_PER_LINE-1:0] changed;

  always_comb begin
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      changed[w] = macro_rd_data[w*WORD_W+:WORD_W] != active_data_q[w*WORD_W+:WORD_W];
    end
  end

  // ENGINE
  assign idle_o = state_q == ENGINE_IDLE;
  assign start_o = state_q == ENGINE_IDLE && head_valid_i;
  assign active_entry_o = active_entry_q;

  always_comb begin
    finish_o = 1'b0;
    finish_kind_o = FINISH_FREE;
    finish_failed_o = 1'b0;
    skip_o = 1'b0;
    verify_fail_o = 1'b0;
    retire_o = 1'b0;
    if (state_q == ENGINE_COMPARE_WAIT && compare_return) begin
      if (restart_i) begin
        finish_o = 1'b1;
        finish_kind_o = FINISH_REQUEUE;
      end else if (changed == '0) begin
        finish_o = 1'b1;
        finish_kind_o = FINISH_FREE;
        skip_o = 1'b1;
      end
    end
    if (state_q == ENGINE_WRITE_WAIT && macro_wr_done) begin
      verify_fail_o = macro_wr_fail;
      if (restart_i) begin
        finish_o = 1'b1;
        finish_kind_o = FINISH_REQUEUE;
        finish_failed_o = macro_wr_fail;
      end else if (!macro_wr_fail) begin
        finish_o = 1'b1;
        finish_kind_o = FINISH_FREE;
      end else if (retries_q >= retry_limit_i) begin
        finish_o = 1'b1;
        finish_kind_o = FINISH_RETIRE;
        finish_failed_o = 1'b1;
        retire_o = 1'b1;
      end
    end
  end

  assign write_issue_o = write_issue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q   <= ENGINE_IDLE;
      retries_q <= '0;
    end else begin
      case (state_q)
        ENGINE_IDLE: begin
          if (start_o) begin
            state_q   <= head_full_i ? ENGINE_WRITE_ISSUE : ENGINE_COMPARE_ISSUE;
            retries_q <= '0;
          end
        end
        ENGINE_COMPARE_ISSUE: begin
          if (compare_issue) state_q <= ENGINE_COMPARE_WAIT;
        end
        ENGINE_COMPARE_WAIT: begin
          if (compare_return) state_q <= finish_o ? ENGINE_IDLE : ENGINE_WRITE_ISSUE;
        end
        ENGINE_WRITE_ISSUE: begin
          if (write_issue) state_q <= ENGINE_WRITE_WAIT;
        end
        ENGINE_WRITE_WAIT: begin
          if (macro_wr_done) begin
            if (finish_o) begin
              state_q <= ENGINE_IDLE;
            end else begin
              state_q   <= ENGINE_WRITE_ISSUE;
              retries_q <= retries_q + 1'b1;
            end
          end
        end
        default: state_q <= ENGINE_IDLE;
      endcase
    end
  end

  // ACTIVE LINE
  // The line comes from the write-queue RAM one cycle after the start. A fill can be issued in
  // that cycle, so the macro takes the line from the RAM port until the copy is loaded.
  assign active_data = load_q ? head_data_i : active_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_q <= 1'b0;
    end else begin
      load_q <= start_o;
    end
  end

  always_ff @(posedge clk) begin
    if (load_q) active_data_q <= head_data_i;
  end

  // After a failed verify the row holds unknown words, so the retry writes all of them.
  always_ff @(posedge clk) begin
    if (start_o) begin
      active_entry_q <= head_entry_i;
      active_row_q   <= head_row_i;
      active_wen_q   <= ALL_WORDS;
    end else if (state_q == ENGINE_COMPARE_WAIT && compare_return) begin
      active_wen_q <= {1'b1, changed};
    end else if (state_q == ENGINE_WRITE_WAIT && macro_wr_done) begin
      active_wen_q <= ALL_WORDS;
    end
  end

endmodule
