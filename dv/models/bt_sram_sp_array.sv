// Behavioral model of a single-port SRAM macro, with bit-flip injection.
module bt_sram_sp_array #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(DEPTH)-1:0] addr_in,
    input  logic [        WIDTH-1:0] wd_in,
    output logic [        WIDTH-1:0] rd_out
);

`ifndef SYNTHESIS
  import bt_sram_inject_pkg::*;
`endif

  localparam int ADDR_W = $clog2(DEPTH);

  logic [WIDTH-1:0] mem[DEPTH];

`ifndef SYNTHESIS
  logic [NUMBER_W-1:0] ram_number;

  initial ram_number = NUMBER_W'(register_instance($sformatf("%m"), DEPTH, WIDTH));
`endif

  // ARRAY
  // Test controls live in a package shared with the testbench and are updated in place, so
  // this block writes them and the array with blocking assignments. A write leaves the read
  // data as it was.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    logic [WIDTH-1:0] read_flip;
    read_flip = '0;
`ifndef SYNTHESIS
    if (armed) begin
      if (flip_row_request[ram_number]) begin
        mem[ADDR_W'(flip_row_index[ram_number])] =
            mem[ADDR_W'(flip_row_index[ram_number])] ^ flip_row_mask[ram_number][WIDTH-1:0];
        flip_row_request[ram_number] = 1'b0;
      end
      if (peek_request[ram_number]) begin
        peek_data[ram_number] = MAX_WIDTH'(mem[ADDR_W'(peek_index[ram_number])]);
        peek_request[ram_number] = 1'b0;
      end
      if (ce_in && !we_in) begin
        read_flip = flip_read_mask[ram_number][WIDTH-1:0];
        flip_read_mask[ram_number] = '0;
      end
    end
`endif
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] = wd_in;
      end else begin
        rd_out <= mem[addr_in] ^ read_flip;
      end
`ifndef SYNTHESIS
      if (we_in) writes_done[ram_number]++;
      else reads_done[ram_number]++;
`endif
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
