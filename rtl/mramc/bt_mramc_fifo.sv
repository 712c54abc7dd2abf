// Flop FIFO of small indices.
module bt_mramc_fifo #(
    parameter int DEPTH = 16,
    parameter int WIDTH = 4
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push_i,
    input  logic [WIDTH-1:0] push_data_i,
    input  logic             pop_i,
    output logic             empty_o,
    output logic [WIDTH-1:0] head_o
);

  localparam int PTR_W = $clog2(DEPTH);

  if (DEPTH < 2 || (1 << PTR_W) != DEPTH) begin : g_depth_error
    $error("bt_mramc_fifo: DEPTH must be a power of two");
  end

  logic [WIDTH-1:0] storage_q[DEPTH];
  logic [PTR_W-1:0] read_ptr_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W:0] count_q;

  assign empty_o = count_q == '0;
  assign head_o  = storage_q[read_ptr_q];

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      if (push_i) write_ptr_q <= write_ptr_q + 1'b1;
      if (pop_i) read_ptr_q <= read_ptr_q + 1'b1;
      if (push_i && !pop_i) begin
        count_q <= count_q + 1'b1;
      end else if (pop_i && !push_i) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push_i) storage_q[write_ptr_q] <= push_data_i;
  end

endmodule
