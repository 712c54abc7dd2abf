// Port view of the MRAM macro, read by elab in place of its behavioral model.
(* blackbox *)
module bt_mram_array
  import bt_pkg::*;
#(
    parameter int ROWS = 3072,
    parameter int INSTANCE = 0,
    parameter int READ_LATENCY = 13,
    parameter int READ_INTERVAL = 2,
    parameter int WRITE_CYCLES = 40
) (
    input  logic                    clk,
    input  logic                    rst_n,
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
endmodule
