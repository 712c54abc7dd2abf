// Address range check for one RAM port, bound into the RAM wrappers.
module bt_ram_addr_checker #(
    parameter int DEPTH = 1024
) (
    input logic                     clk,
    input logic                     en,
    input logic [$clog2(DEPTH)-1:0] addr
);

  localparam int AddrW = $clog2(DEPTH);

`ifndef SYNTHESIS
  // Only a depth that is not a power of two leaves addresses out of range.
  if (DEPTH < (2 ** AddrW)) begin : g_range
    a_addr_in_range :
    assert property (@(posedge clk) en |-> int'(addr) < DEPTH)
    else $error("RAM address %0d out of range, depth %0d", addr, DEPTH);
  end
`endif

endmodule
