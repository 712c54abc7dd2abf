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

  // A read and a write of one address in the same cycle return the old data (read-first).
`ifdef SYNTHESIS
  import bt_macro_pkg::*;

  localparam int AddrW = $clog2(DEPTH);

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops
    // FLIP-FLOP ARRAY
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en_i) begin
        mem[wr_addr_i] <= wr_data_i;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en_i) begin
        rd_data_o <= mem[rd_addr_i];
      end
    end
  end else begin : g_macros
    // REGISTER-FILE TILES
    // The register files are not specified for a read and a write of one row in the same
    // cycle, so read-first holds only in the behavioral model.
    localparam int Macro = pick_rf(DEPTH, WIDTH);
    localparam int MacroDepth = RfDepth[Macro];
    localparam int MacroWidth = RfWidth[Macro];
    localparam int MacroAddrW = $clog2(MacroDepth);
    localparam int Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int RowW = Rows > 1 ? $clog2(Rows) : 1;
    localparam int UsedAddrW = AddrW < MacroAddrW ? AddrW : MacroAddrW;
    localparam int ControlW = 2 * UsedAddrW + 2;

    logic [Columns*MacroWidth-1:0] wide_wdata;
    logic [Rows-1:0][Columns*MacroWidth-1:0] row_rdata;
    logic [MacroAddrW-1:0] read_addr;
    logic [MacroAddrW-1:0] write_addr;
    logic [RowW-1:0] read_row;
    logic [RowW-1:0] write_row;
    logic [RowW-1:0] read_row_q;

    assign wide_wdata = (Columns * MacroWidth)'(wr_data_i);

    if (Rows > 1) begin : g_rows
      assign read_addr  = rd_addr_i[MacroAddrW-1:0];
      assign write_addr = wr_addr_i[MacroAddrW-1:0];
      assign read_row   = RowW'(rd_addr_i[AddrW-1:MacroAddrW]);
      assign write_row  = RowW'(wr_addr_i[AddrW-1:MacroAddrW]);
    end else begin : g_one_row
      assign read_addr  = MacroAddrW'(rd_addr_i);
      assign write_addr = MacroAddrW'(wr_addr_i);
      assign read_row   = '0;
      assign write_row  = '0;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic [ControlW-1:0] row_control;

      assign row_control = {
        rd_en_i && read_row == RowW'(r),
        read_addr[UsedAddrW-1:0],
        wr_en_i && write_row == RowW'(r),
        write_addr[UsedAddrW-1:0]
      };

      for (genvar c = 0; c < Columns; c++) begin : g_column
        logic [ControlW-1:0] tile_control;

        // Every tile of a wide row takes its controls through buffers of its own. ABC does not
        // see the macro pin loads and otherwise drives the whole row from one small gate.
        // Address bits above the wrapper's own address are tied low and skip the buffers.
        if (Columns > 1) begin : g_buffered
          for (genvar b = 0; b < ControlW; b++) begin : g_bit
            BUFx2_ASAP7_75t_R u_buffer (
                .A(row_control[b]),
                .Y(tile_control[b])
            );
          end
        end else begin : g_direct
          assign tile_control = row_control;
        end

        bt_ram_1r1w_macro #(
            .MACRO(Macro)
        ) u_tile (
            .clk      (clk),
            .rd_en_i  (tile_control[ControlW-1]),
            .rd_addr_i(MacroAddrW'(tile_control[ControlW-2-:UsedAddrW])),
            .rd_data_o(row_rdata[r][c*MacroWidth+:MacroWidth]),
            .wr_en_i  (tile_control[UsedAddrW]),
            .wr_addr_i(MacroAddrW'(tile_control[UsedAddrW-1:0])),
            .wr_data_i(wide_wdata[c*MacroWidth+:MacroWidth])
        );
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en_i) begin
        read_row_q <= read_row;
      end
    end

    assign rd_data_o = row_rdata[read_row_q][WIDTH-1:0];
  end
`else
  // BEHAVIORAL MODEL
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
`endif

endmodule
