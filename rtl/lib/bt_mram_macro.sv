// MRAM macro wrapper: one sub-array of 512-bit lines with their BCH check bits.
module bt_mram_macro
  import bt_pkg::*;
#(
    parameter int ROWS = 3072
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [             5:0] instance_id,  // model controls, simulation only
    input  logic                    cmd_valid_i,
    input  logic                    cmd_write_i,
    input  logic [$clog2(ROWS)-1:0] cmd_row_i,
    input  logic [  MRAM_ROW_W-1:0] cmd_data_i,
    input  logic [  MRAM_WEN_W-1:0] cmd_wen_i,
    output logic                    busy_o,
    output logic                    rd_valid_o,
    output logic [  MRAM_ROW_W-1:0] rd_data_o,
    output logic                    wr_done_o,
    output logic                    wr_fail_o
);

  // MACRO TIMING
  localparam int READ_LATENCY = 13;
  localparam int READ_INTERVAL = 2;
  localparam int WRITE_CYCLES = 40;

  if (ROWS < 2) begin : g_rows_error
    $error("bt_mram_macro: ROWS must be at least 2");
  end

`ifdef SYNTHESIS
  // SRAM STAND-IN
  bt_mram_sram #(
      .ROWS         (ROWS),
      .READ_LATENCY (READ_LATENCY),
      .READ_INTERVAL(READ_INTERVAL),
      .WRITE_CYCLES (WRITE_CYCLES)
  ) u_array (
      .clk        (clk),
      .rst_n      (rst_n),
      .cmd_valid_i(cmd_valid_i),
      .cmd_write_i(cmd_write_i),
      .cmd_row_i  (cmd_row_i),
      .cmd_data_i (cmd_data_i),
      .cmd_wen_i  (cmd_wen_i),
      .busy_o     (busy_o),
      .rd_valid_o (rd_valid_o),
      .rd_data_o  (rd_data_o),
      .wr_done_o  (wr_done_o),
      .wr_fail_o  (wr_fail_o)
  );
`else
  // BEHAVIORAL MODEL
  bt_mram_array #(
      .ROWS         (ROWS),
      .READ_LATENCY (READ_LATENCY),
      .READ_INTERVAL(READ_INTERVAL),
      .WRITE_CYCLES (WRITE_CYCLES)
  ) u_array (
      .clk        (clk),
      .rst_n      (rst_n),
      .instance_id(instance_id),
      .cmd_valid_i(cmd_valid_i),
      .cmd_write_i(cmd_write_i),
      .cmd_row_i  (cmd_row_i),
      .cmd_data_i (cmd_data_i),
      .cmd_wen_i  (cmd_wen_i),
      .busy_o     (busy_o),
      .rd_valid_o (rd_valid_o),
      .rd_data_o  (rd_data_o),
      .wr_done_o  (wr_done_o),
      .wr_fail_o  (wr_fail_o)
  );

`endif

endmodule
