// Clock enable of one bank from its idle time and its wake sources.
module bt_pwr_gate (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        gate_en,    // CTRL.clock_gate_en
    input  logic [15:0] gate_idle,  // GATE_IDLE
    input  logic        bank_idle,
    input  logic        wake,
    output logic        clock_en
);

  localparam logic [15:0] MinIdle = 16'd2;

  logic [15:0] limit;
  logic [15:0] idle_count_q;
  logic        stopped;

  assign limit   = gate_idle < MinIdle ? MinIdle : gate_idle;
  assign stopped = idle_count_q >= limit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_count_q <= '0;
    end else if (!gate_en || wake || !bank_idle) begin
      idle_count_q <= '0;
    end else if (!stopped) begin
      idle_count_q <= idle_count_q + 16'd1;
    end
  end

  // The bank flops reset synchronously, so the gate is open throughout reset.
  assign clock_en = !rst_n || !gate_en || wake || !stopped;

endmodule
