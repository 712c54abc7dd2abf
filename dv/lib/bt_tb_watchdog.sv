// Cycle watchdog that stops a testbench which runs too long.
module bt_tb_watchdog #(
    parameter int unsigned MAX_CYCLES = 1_000_000
) (
    input logic clk
);

  int unsigned limit;
  int unsigned cycles;

  initial begin
    if (!$value$plusargs("max_cycles=%d", limit)) limit = MAX_CYCLES;
    cycles = 0;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= limit) begin
      $fatal(1, "watchdog: no end of test after %0d cycles", limit);
    end
  end

endmodule
