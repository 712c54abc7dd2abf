// Row array interleaved over four single-port RAMs by the two low bits of the row index.
module bt_bank_rows #(
    parameter  int ROWS  = 1024,
    parameter  int WIDTH = 64,
    localparam int ROW_W = $clog2(ROWS)
) (
    input logic clk,

    // read, data the next cycle
    input  logic             read_valid,
    input  logic [ROW_W-1:0] read_row,
    output logic [WIDTH-1:0] read_data,

    // write
    input logic             write_valid,
    input logic [ROW_W-1:0] write_row,
    input logic [WIDTH-1:0] write_data
);

  // Small arrays keep the macro's minimum depth of two.
  localparam int DEPTH = (ROWS / 4 < 2) ? 2 : ROWS / 4;
  localparam int ADDR_W = $clog2(DEPTH);

  if (ROWS < 4 || (1 << ROW_W) != ROWS) begin : g_rows_error
    $error("bt_bank_rows: ROWS must be a power of two and at least 4");
  end

  // RAMS
  logic [3:0][WIDTH-1:0] ram_data;
  logic [1:0] read_ram;

  for (genvar r = 0; r < 4; r++) begin : g_ram
    logic read_here;
    logic write_here;

    assign read_here  = read_valid && read_row[1:0] == 2'(r);
    assign write_here = write_valid && write_row[1:0] == 2'(r);

    bt_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk    (clk),
        .en_i   (read_here || write_here),
        .we_i   (write_here),
        .addr_i (write_here ? ADDR_W'(write_row >> 2) : ADDR_W'(read_row >> 2)),
        .wdata_i(write_data),
        .rdata_o(ram_data[r])
    );
  end

  // READ DATA
  always_ff @(posedge clk) begin
    if (read_valid) read_ram <= read_row[1:0];
  end

  assign read_data = ram_data[read_ram];

endmodule
