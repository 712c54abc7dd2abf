// One tag-shadow sub-array: a held word written with verify and retry, and plain reads.
module bt_pwr_slot
  import bt_pkg::*;
#(
    parameter int ROWS = 193,
    parameter int SET_W = 10,
    localparam int ROW_W = $clog2(ROWS)
) (
    input logic       clk,
    input logic       rst_n,
    input logic [5:0] instance_id,  // MRAM model number
    input logic [2:0] retry_limit,
    input logic       stop,         // no further retries

    // WRITE
    input  logic                  load_valid,
    output logic                  load_ready,
    input  logic [MRAM_ROW_W-1:0] load_data,
    input  logic [     ROW_W-1:0] load_row,
    input  logic                  load_validity,
    input  logic [     SET_W-1:0] load_set_first,
    input  logic [     SET_W-1:0] load_set_last,

    output logic             done_valid,
    input  logic             done_ready,
    output logic             done_fail,
    output logic             done_validity,
    output logic [SET_W-1:0] done_set_first,
    output logic [SET_W-1:0] done_set_last,

    // READ
    input  logic                  read_valid,
    output logic                  read_ready,
    input  logic [     ROW_W-1:0] read_row,
    output logic                  rd_valid,
    output logic [MRAM_ROW_W-1:0] rd_data
);

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_ISSUE,
    SLOT_WAIT,
    SLOT_DONE
  } slot_state_e;

  slot_state_e                  state_q;
  logic        [MRAM_ROW_W-1:0] data_q;
  logic        [     ROW_W-1:0] row_q;
  logic        [           2:0] attempts_q;  // retries made
  logic                         fail_q;
  logic                         validity_q;
  logic        [     SET_W-1:0] set_first_q;
  logic        [     SET_W-1:0] set_last_q;

  logic                         cmd_valid;
  logic                         cmd_write;
  logic        [     ROW_W-1:0] cmd_row;
  logic                         busy;
  logic                         wr_done;
  logic                         wr_fail;

  assign load_ready = state_q == SLOT_FREE;
  assign read_ready = state_q == SLOT_FREE && !busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= SLOT_FREE;
    end else begin
      case (state_q)
        SLOT_FREE: begin
          if (load_valid) state_q <= SLOT_ISSUE;
        end
        SLOT_ISSUE: begin
          if (!busy) state_q <= SLOT_WAIT;
        end
        SLOT_WAIT: begin
          if (wr_done) begin
            if (wr_fail && !stop && attempts_q < retry_limit) begin
              state_q <= SLOT_ISSUE;
            end else begin
              state_q <= SLOT_DONE;
            end
          end
        end
        SLOT_DONE: begin
          if (done_ready) state_q <= SLOT_FREE;
        end
        default: state_q <= SLOT_FREE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == SLOT_FREE && load_valid) begin
      data_q      <= load_data;
      row_q       <= load_row;
      attempts_q  <= '0;
      validity_q  <= load_validity;
      set_first_q <= load_set_first;
      set_last_q  <= load_set_last;
    end else if (state_q == SLOT_WAIT && wr_done) begin
      attempts_q <= attempts_q + 3'd1;
      fail_q     <= wr_fail;
    end
  end

  assign done_valid     = state_q == SLOT_DONE;
  assign done_fail      = fail_q;
  assign done_validity  = validity_q;
  assign done_set_first = set_first_q;
  assign done_set_last  = set_last_q;

  // MACRO
  assign cmd_valid      = state_q == SLOT_ISSUE || (state_q == SLOT_FREE && read_valid);
  assign cmd_write      = state_q == SLOT_ISSUE;
  assign cmd_row        = state_q == SLOT_ISSUE ? row_q : read_row;

  bt_mram_macro #(
      .ROWS(ROWS)
  ) u_macro (
      .clk        (clk),
      .rst_n      (rst_n),
      .instance_id(instance_id),
      .cmd_valid_i(cmd_valid),
      .cmd_write_i(cmd_write),
      .cmd_row_i  (cmd_row),
      .cmd_data_i (data_q),
      .cmd_wen_i  ('1),
      .busy_o     (busy),
      .rd_valid_o (rd_valid),
      .rd_data_o  (rd_data),
      .wr_done_o  (wr_done),
      .wr_fail_o  (wr_fail)
  );

endmodule
