// Order of the per-core input queues against a flip-flop copy of every queue.
`ifndef SYNTHESIS
module bt_bank_inq_checker
  import bt_pkg::*;
#(
    parameter int ROW_W = 4
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic      [NUM_CORES-1:0] arrive,
    input bank_req_t                 req,
    input logic      [NUM_CORES-1:0] head_valid,
    input bank_req_t [NUM_CORES-1:0] head,
    input logic      [NUM_CORES-1:0] pop,
    input logic                      ram_read,
    input logic      [    ROW_W-1:0] ram_read_row,
    input logic                      ram_write,
    input logic      [    ROW_W-1:0] ram_write_row
);

  localparam int PTR_W = $clog2(INPUT_QUEUE_DEPTH);
  localparam int COUNT_W = $clog2(INPUT_QUEUE_DEPTH + 1);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // COPY OF THE QUEUES
  bank_req_t [NUM_CORES-1:0][INPUT_QUEUE_DEPTH-1:0] copy;
  logic [NUM_CORES-1:0][PTR_W-1:0] copy_read;
  logic [NUM_CORES-1:0][PTR_W-1:0] copy_write;
  logic [NUM_CORES-1:0][COUNT_W-1:0] copy_count;
  logic [NUM_CORES-1:0] copy_push;
  logic [NUM_CORES-1:0] copy_pop;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      copy_pop[c]  = pop[c] && copy_count[c] != '0;
      copy_push[c] = arrive[c] && !(pop[c] && copy_count[c] == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_read  <= '0;
      copy_write <= '0;
      copy_count <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (copy_push[c]) begin
          copy[c][copy_write[c]] <= req;
          copy_write[c] <= copy_write[c] + PTR_W'(1);
        end
        if (copy_pop[c]) copy_read[c] <= copy_read[c] + PTR_W'(1);
        copy_count[c] <= copy_count[c] + COUNT_W'(copy_push[c]) - COUNT_W'(copy_pop[c]);
      end
    end
  end

  // PROPERTIES
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    a_no_overflow :
    assert property (copy_push[c] && !copy_pop[c] |-> copy_count[c] != COUNT_W'(INPUT_QUEUE_DEPTH))
    else $error("input queue: core %0d sent a request to a full queue", c);

    a_head_valid :
    assert property (head_valid[c] == (copy_count[c] != '0 || arrive[c]))
    else $error("input queue: core %0d head valid does not match its queue", c);

    a_head :
    assert property (copy_count[c] != '0 |-> head[c] == copy[c][copy_read[c]])
    else $error("input queue: core %0d head is not its oldest request", c);

    a_pop_valid :
    assert property (pop[c] |-> head_valid[c])
    else $error("input queue: core %0d popped with no head", c);
  end

  // The register-file macros leave a read and a write of one row in one cycle undefined.
  a_ram_rows :
  assert property (ram_read && ram_write |-> ram_read_row != ram_write_row)
  else $error("input queue: RAM row %0d read and written in one cycle", ram_read_row);

endmodule
`endif
