// Timing model of the MRAM macro for proofs, with free read data and a free verify result.
module bt_mram_macro
  import bt_pkg::*;
#(
    parameter int ROWS = 3072
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [             5:0] instance_id,  // unused by the proofs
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

  localparam int READ_LATENCY = 13;
  localparam int WRITE_CYCLES = 40;

  // Left undriven on purpose: the proof script turns them into free inputs.
  logic [MRAM_ROW_W-1:0] free_data;
  logic                  free_fail;

  logic                    accept;
  logic [READ_LATENCY-1:0] read_valid_q;
  logic                    read_gap_q;
  logic [             5:0] write_count_q;

  assign busy_o = !rst_n || read_gap_q || write_count_q != '0;
  assign accept = cmd_valid_i && !busy_o;
  assign rd_valid_o = read_valid_q[READ_LATENCY-1];
  assign rd_data_o = free_data;
  assign wr_fail_o = wr_done_o && free_fail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q  <= '0;
      read_gap_q    <= 1'b0;
      write_count_q <= '0;
      wr_done_o     <= 1'b0;
    end else begin
      read_valid_q <= {read_valid_q[READ_LATENCY-2:0], accept && !cmd_write_i};
      read_gap_q   <= accept && !cmd_write_i;
      wr_done_o    <= write_count_q == 6'd1;
      if (accept && cmd_write_i) write_count_q <= 6'(WRITE_CYCLES);
      else if (write_count_q != '0) write_count_q <= write_count_q - 1'b1;
    end
  end

endmodule
