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

`ifdef SYNTHESIS
  import bt_macro_pkg::*;

  localparam int AddrW = $clog2(DEPTH);

  if (DEPTH * WIDTH <= SP_FLOP_MAX_BITS) begin : g_flops
    // FLIP-FLOP ARRAY
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en_i) begin
        if (we_i) begin
          mem[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem[addr_i];
        end
      end
    end
  end else begin : g_macros
    // MACRO TILES
    // Rows tile the depth and columns the width. Unused top bits of the last column are
    // written as zero and never read.
    localparam int Macro = pick_sp(DEPTH, WIDTH);
    localparam int MacroDepth = SpDepth[Macro];
    localparam int MacroWidth = SpWidth[Macro];
    localparam int MacroAddrW = $clog2(MacroDepth);
    localparam int Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int RowW = Rows > 1 ? $clog2(Rows) : 1;

    logic [Columns*MacroWidth-1:0] wide_wdata;
    logic [Rows-1:0][Columns*MacroWidth-1:0] row_rdata;
    logic [MacroAddrW-1:0] macro_addr;
    logic [RowW-1:0] row;
    logic [RowW-1:0] read_row_q;

    assign wide_wdata = (Columns * MacroWidth)'(wdata_i);

    if (Rows > 1) begin : g_rows
      assign macro_addr = addr_i[MacroAddrW-1:0];
      assign row = RowW'(addr_i[AddrW-1:MacroAddrW]);
    end else begin : g_one_row
      assign macro_addr = MacroAddrW'(addr_i);
      assign row = '0;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic                          row_en;
      logic                          row_we;
      logic [        MacroAddrW-1:0] row_addr;
      logic [Columns*MacroWidth-1:0] row_wdata;

      // Each row gets its own copy of the inputs, gated by its enable, because a shared net
      // into every tile is not buffered before placement and is far too slow. A macro ignores
      // its inputs while its enable is low, so the gating changes nothing.
      assign row_en = en_i && row == RowW'(r);

      if (Rows > 1) begin : g_gated
        assign row_we    = we_i && row_en;
        assign row_addr  = macro_addr & {MacroAddrW{row_en}};
        assign row_wdata = wide_wdata & {(Columns * MacroWidth) {row_we}};
      end else begin : g_direct
        assign row_we    = we_i;
        assign row_addr  = macro_addr;
        assign row_wdata = wide_wdata;
      end

      localparam int UsedAddrW = AddrW < MacroAddrW ? AddrW : MacroAddrW;
      localparam int ControlW = UsedAddrW + 2;

      logic [ControlW-1:0] row_control;

      assign row_control = {row_en, row_we, row_addr[UsedAddrW-1:0]};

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

        bt_ram_sp_macro #(
            .MACRO(Macro)
        ) u_tile (
            .clk    (clk),
            .en_i   (tile_control[ControlW-1]),
            .we_i   (tile_control[UsedAddrW]),
            .addr_i (MacroAddrW'(tile_control[UsedAddrW-1:0])),
            .wdata_i(row_wdata[c*MacroWidth+:MacroWidth]),
            .rdata_o(row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end
    end

    // The output follows the row of the last read. A write into that row changes the macro
    // output, so read data is only defined in the cycle after its read.
    always_ff @(posedge clk) begin
      if (en_i && !we_i) begin
        read_row_q <= row;
      end
    end

    assign rdata_o = row_rdata[read_row_q][WIDTH-1:0];
  end
`else
  // BEHAVIORAL MODEL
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
`endif

endmodule
