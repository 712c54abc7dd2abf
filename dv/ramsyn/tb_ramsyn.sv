// Synthesis views of the RAM and MRAM wrappers against their simulation models.
module tb_ramsyn;

  localparam int SP_CONFIGS = 9;
  localparam int SpDepth[SP_CONFIGS] = '{16, 64, 128, 193, 193, 300, 1024, 3072, 16};
  localparam int SpWidth[SP_CONFIGS] = '{8, 64, 75, 64, 21, 40, 576, 21, 130};
  localparam int TP_CONFIGS = 5;
  localparam int TpDepth[TP_CONFIGS] = '{16, 1024, 128, 200, 8};
  localparam int TpWidth[TP_CONFIGS] = '{8, 3, 64, 100, 583};
  localparam int MRAM_CONFIGS = 3;
  localparam int MramRows[MRAM_CONFIGS] = '{64, 193, 3072};

  logic clk = 1'b0;

  always #5 clk = ~clk;

  bt_tb_watchdog #(.MAX_CYCLES(500_000)) u_watchdog (.clk(clk));

  // PAIRS
  longint sp_compared  [  SP_CONFIGS];
  longint tp_compared  [  TP_CONFIGS];
  longint tp_collisions[  TP_CONFIGS];
  longint mram_compared[MRAM_CONFIGS];
  longint mram_resets  [MRAM_CONFIGS];

  for (genvar i = 0; i < SP_CONFIGS; i++) begin : g_sp
    tb_ramsyn_sp #(
        .DEPTH(SpDepth[i]),
        .WIDTH(SpWidth[i])
    ) u_pair (
        .clk     (clk),
        .compared(sp_compared[i])
    );
  end

  for (genvar i = 0; i < TP_CONFIGS; i++) begin : g_tp
    tb_ramsyn_1r1w #(
        .DEPTH(TpDepth[i]),
        .WIDTH(TpWidth[i])
    ) u_pair (
        .clk       (clk),
        .compared  (tp_compared[i]),
        .collisions(tp_collisions[i])
    );
  end

  for (genvar i = 0; i < MRAM_CONFIGS; i++) begin : g_mram
    tb_ramsyn_mram #(
        .ROWS(MramRows[i])
    ) u_pair (
        .clk            (clk),
        .compared       (mram_compared[i]),
        .resets_in_write(mram_resets[i])
    );
  end

  // RUN
  // Every pair must have compared reads, so a pair whose traffic never reached the data
  // fails instead of passing silently.
  initial begin
    int cycles;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    for (int i = 0; i < SP_CONFIGS; i++) begin
      $display("sp %0dx%0d: %0d reads compared", SpDepth[i], SpWidth[i], sp_compared[i]);
      bt_tb_pkg::check(sp_compared[i] > 100, $sformatf(
                       "sp %0dx%0d: only %0d reads compared", SpDepth[i], SpWidth[i], sp_compared[i]
                       ));
    end
    for (int i = 0; i < TP_CONFIGS; i++) begin
      $display("1r1w %0dx%0d: %0d reads compared, %0d same-row reads of a macro view skipped",
               TpDepth[i], TpWidth[i], tp_compared[i], tp_collisions[i]);
      bt_tb_pkg::check(
          tp_compared[i] > 100, $sformatf(
          "1r1w %0dx%0d: only %0d reads compared", TpDepth[i], TpWidth[i], tp_compared[i]));
    end
    for (int i = 0; i < MRAM_CONFIGS; i++) begin
      $display("mram %0d rows: %0d reads compared, %0d resets during a write", MramRows[i],
               mram_compared[i], mram_resets[i]);
      bt_tb_pkg::check(mram_compared[i] > 20, $sformatf(
                       "mram %0d rows: only %0d reads compared", MramRows[i], mram_compared[i]));
    end
    bt_tb_pkg::report("tb_ramsyn");
    $finish;
  end

endmodule
