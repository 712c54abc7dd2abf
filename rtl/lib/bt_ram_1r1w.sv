// Two-port RAM wrapper with one read and one write port.
module bt_ram_1r1w #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     rd_en_i,
    input  logic [$clog2(DEPTH)-1:0] rd_addr_i,
    output logic [        WIDTH-1:0] rd_data_o,
    input  logic                     wr_en_i,
    input  logic [$clog2(DEPTH)-1:0] wr_addr_i,
    input  logic [        WIDTH-1:0] wr_data_i
);

  // PARAMETER CHECK
  if (DEPTH < 2) begin : g_depth_error
    $error("bt_ram_1r1w: DEPTH must be at least 2");
  end

  // MACRO
  // A read and a write of one address in the same cycle return the old data (read-first).
  bt_sram_1r1w_array #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_array (
      .clk       (clk),
      .rd_ce_in  (rd_en_i),
      .rd_addr_in(rd_addr_i),
      .rd_out    (rd_data_o),
      .wr_ce_in  (wr_en_i),
      .wr_addr_in(wr_addr_i),
      .wd_in     (wr_data_i)
  );

endmodule
