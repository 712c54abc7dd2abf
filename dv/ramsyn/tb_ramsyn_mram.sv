// One MRAM macro wrapper in its synthesis view (the SRAM stand-in) beside the MRAM model.
module tb_ramsyn_mram
  import bt_pkg::*;
#(
    parameter int ROWS = 64
) (
    input  logic   clk,
    output longint compared,
    output longint resets_in_write  // resets that cut a write short
);

  localparam int RowW = $clog2(ROWS);
  localparam int HotRows = 4;
  localparam int ReadLatency = 13;  // as in bt_mram_macro
  localparam int ReadInterval = 2;
  localparam int WriteCycles = 40;

  logic                  rst_n;
  logic                  cmd_valid;
  logic                  cmd_write;
  logic [      RowW-1:0] cmd_row;
  logic [MRAM_ROW_W-1:0] cmd_data;
  logic [MRAM_WEN_W-1:0] cmd_wen;

  logic                  view_busy;
  logic                  view_rd_valid;
  logic [MRAM_ROW_W-1:0] view_rd_data;
  logic                  view_wr_done;
  logic                  view_wr_fail;
  logic                  model_busy;
  logic                  model_rd_valid;
  logic [MRAM_ROW_W-1:0] model_rd_data;
  logic                  model_wr_done;
  logic                  model_wr_fail;

  bt_mram_macro #(
      .ROWS(ROWS)
  ) u_view (
      .clk        (clk),
      .rst_n      (rst_n),
      .instance_id('0),
      .cmd_valid_i(cmd_valid),
      .cmd_write_i(cmd_write),
      .cmd_row_i  (cmd_row),
      .cmd_data_i (cmd_data),
      .cmd_wen_i  (cmd_wen),
      .busy_o     (view_busy),
      .rd_valid_o (view_rd_valid),
      .rd_data_o  (view_rd_data),
      .wr_done_o  (view_wr_done),
      .wr_fail_o  (view_wr_fail)
  );

  bt_mram_array #(
      .ROWS         (ROWS),
      .READ_LATENCY (ReadLatency),
      .READ_INTERVAL(ReadInterval),
      .WRITE_CYCLES (WriteCycles)
  ) u_model (
      .clk        (clk),
      .rst_n      (rst_n),
      .instance_id('0),
      .cmd_valid_i(cmd_valid),
      .cmd_write_i(cmd_write),
      .cmd_row_i  (cmd_row),
      .cmd_data_i (cmd_data),
      .cmd_wen_i  (cmd_wen),
      .busy_o     (model_busy),
      .rd_valid_o (model_rd_valid),
      .rd_data_o  (model_rd_data),
      .wr_done_o  (model_wr_done),
      .wr_fail_o  (model_wr_fail)
  );

  // STIMULUS
  int unsigned hot[HotRows];
  logic [MRAM_WEN_W-1:0] written[ROWS];  // groups of the row written so far
  logic [MRAM_WEN_W-1:0] read_masks[$];  // groups to compare, per read in flight
  int unsigned read_rows[$];
  bit writing = 1'b0;
  int unsigned write_row;
  logic [MRAM_WEN_W-1:0] write_wen;
  longint cycle = 0;

  initial begin
    foreach (hot[i]) hot[i] = $urandom_range(ROWS - 1);
    foreach (written[i]) written[i] = '0;
    compared = 0;
    resets_in_write = 0;
    rst_n = 1'b0;
    cmd_valid = 1'b0;
  end

  function automatic logic [MRAM_ROW_W-1:0] random_row();
    logic [MRAM_ROW_W-1:0] value;
    value = '0;
    for (int i = 0; i < MRAM_ROW_W; i += 32) value = (value << 32) | MRAM_ROW_W'($urandom);
    return value;
  endfunction

  function automatic logic [MRAM_ROW_W-1:0] group_mask(input logic [MRAM_WEN_W-1:0] groups);
    logic [MRAM_ROW_W-1:0] mask;
    mask = '0;
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      if (groups[w]) mask[w*WORD_W+:WORD_W] = '1;
    end
    if (groups[WORDS_PER_LINE]) mask[LINE_W+:MRAM_CHECK_W] = '1;
    return mask;
  endfunction

  // Busy, valid, done and fail are compared in every cycle out of reset, and read data in the
  // groups that were written. A reset in the middle of a write leaves that write's groups
  // unknown, because the model damages them and the stand-in does not write them at all.
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      bt_tb_pkg::check(
          {view_busy, view_rd_valid, view_wr_done, view_wr_fail} ==
                           {model_busy, model_rd_valid, model_wr_done, model_wr_fail},
          $sformatf(
          "mram %0d rows, cycle %0d: busy, rd_valid, wr_done, wr_fail %b in the view, %b in the model",
          ROWS,
          cycle,
          {
            view_busy, view_rd_valid, view_wr_done, view_wr_fail
          },
          {
            model_busy, model_rd_valid, model_wr_done, model_wr_fail
          }
          ));
      if (model_rd_valid && read_masks.size() > 0) begin
        logic [MRAM_ROW_W-1:0] mask;
        int unsigned row;
        mask = group_mask(read_masks.pop_front());
        row  = read_rows.pop_front();
        if (mask != '0) begin
          compared <= compared + 1;
          bt_tb_pkg::check((view_rd_data & mask) == (model_rd_data & mask), $sformatf(
                           "mram %0d rows: row %0d reads %h in the view, %h in the model",
                           ROWS,
                           row,
                           view_rd_data & mask,
                           model_rd_data & mask
                           ));
        end
      end
      if (model_wr_done) begin
        written[write_row] = written[write_row] | write_wen;
        writing = 1'b0;
      end
      if (cmd_valid && !model_busy) begin
        if (cmd_write) begin
          writing   = 1'b1;
          write_row = int'(cmd_row);
          write_wen = cmd_wen;
        end else begin
          read_masks.push_back(written[cmd_row]);
          read_rows.push_back(int'(cmd_row));
        end
      end
    end else begin
      if (writing) begin
        written[write_row] = written[write_row] & ~write_wen;
        resets_in_write <= resets_in_write + 1;
      end
      writing = 1'b0;
      read_masks.delete();
      read_rows.delete();
    end

    // a short reset now and then, often in the middle of a write
    rst_n <= cycle > 4 && $urandom_range(999) != 0;
    cmd_valid <= $urandom_range(99) < 50;
    cmd_write <= $urandom_range(99) < 35;
    cmd_row <= RowW'($urandom_range(
        1
    ) == 1 ? hot[$urandom_range(
        HotRows-1
    )] : $urandom_range(
        ROWS - 1
    ));
    cmd_data <= random_row();
    cmd_wen <= $urandom_range(3) == 0 ? '1 : MRAM_WEN_W'($urandom);
  end

endmodule
