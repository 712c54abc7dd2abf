// Single-port RAM wrapper in front of the SRAM macro.
module bt_ram_sp #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

  // PARAMETER CHECK
  if (DEPTH < 2) begin : g_depth_error
    $error("bt_ram_sp: DEPTH must be at least 2");
  end

  // MACRO
  bt_sram_sp_array #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_array (
      .clk    (clk),
      .ce_in  (en_i),
      .we_in  (we_i),
      .addr_in(addr_i),
      .wd_in  (wdata_i),
      .rd_out (rdata_o)
  );

endmodule
