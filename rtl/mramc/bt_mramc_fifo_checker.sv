// Overflow and underflow properties of the controller FIFOs.
`ifndef SYNTHESIS
module bt_mramc_fifo_checker (
    input logic clk,
    input logic rst_n,
    input logic push_i,
    input logic pop_i,
    input logic empty_o,
    input logic full_o    // count at depth
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_no_overflow :
  assert property (push_i |-> !full_o || pop_i)
  else $error("mramc fifo: push while full");

  a_no_underflow :
  assert property (pop_i |-> !empty_o)
  else $error("mramc fifo: pop while empty");

endmodule

`endif
