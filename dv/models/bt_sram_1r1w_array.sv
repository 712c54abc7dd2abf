// Behavioral model of a two-port register-file macro with one read and one write port, with bit-flip injection.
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
  // Controls are updated in place as in the single-port model. The read comes before the
  // write, so a read and a write of one row in the same cycle return the old data.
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
      if (rd_ce_in) begin
        read_flip = flip_read_mask[ram_number][WIDTH-1:0];
        flip_read_mask[ram_number] = '0;
      end
    end
`endif
    if (rd_ce_in) begin
      rd_out <= mem[rd_addr_in] ^ read_flip;
`ifndef SYNTHESIS
      reads_done[ram_number]++;
`endif
    end
    if (wr_ce_in) begin
      mem[wr_addr_in] = wd_in;
`ifndef SYNTHESIS
      writes_done[ram_number]++;
`endif
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
