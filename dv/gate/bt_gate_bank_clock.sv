// Holds a bank's gated clock at the path the top-level testbench reads.
module bt_gate_bank_clock (
    input logic clk
);
endmodule
