// Holds a bank's gated clock and event outputs at the paths the top-level testbench reads.
module bt_gate_bank
  import bt_pkg::*;
(
    input logic         clk,
    input bank_events_t events
);
endmodule
