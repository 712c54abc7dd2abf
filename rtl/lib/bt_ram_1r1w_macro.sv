// One ASAP7 register-file macro, chosen by its index in bt_macro_pkg.
module bt_ram_1r1w_macro
  import bt_macro_pkg::*;
#(
    parameter  int MACRO = 0,
    localparam int DEPTH = RfDepth[MACRO],
    localparam int WIDTH = RfWidth[MACRO]
) (
    input  logic                     clk,
    input  logic                     rd_en_i,
    input  logic [$clog2(DEPTH)-1:0] rd_addr_i,
    output logic [        WIDTH-1:0] rd_data_o,
    input  logic                     wr_en_i,
    input  logic [$clog2(DEPTH)-1:0] wr_addr_i,
    input  logic [        WIDTH-1:0] wr_data_i
);

  // The cases follow the order of the tables in bt_macro_pkg.
  case (MACRO)
    0: begin : g_fakeregfile_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (clk),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_data_o),
          .wclk     (clk),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_i),
          .wmask_in ('1)
      );
    end
    1: begin : g_fakeregfile_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_data_o),
          .wclk     (clk),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_i),
          .wmask_in ('1)
      );
    end
    2: begin : g_fakeregfile_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_data_o),
          .wclk     (clk),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_i),
          .wmask_in ('1)
      );
    end
    default:
    begin : g_macro_error
      $error("bt_ram_1r1w_macro: no macro with index %0d", MACRO);
    end
  endcase

endmodule
