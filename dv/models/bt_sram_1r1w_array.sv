// Behavioral model of a two-port register-file macro with one read and one write port.
module bt_sram_1r1w_array #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     rd_ce_in,
    input  logic [$clog2(DEPTH)-1:0] rd_addr_in,
    output logic [        WIDTH-1:0] rd_out,
    input  logic                     wr_ce_in,
    input  logic [$clog2(DEPTH)-1:0] wr_addr_in,
    input  logic [        WIDTH-1:0] wd_in
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (wr_ce_in) begin
      mem[wr_addr_in] <= wd_in;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_ce_in) begin
      rd_out <= mem[rd_addr_in];
    end
  end

endmodule
