// Holds CTRL.place_mode at one in the top-level testbench when +LEARNED is given.
module tb_learned_mode;

  // The top-level testbench has no learned-mode option, so the register is forced here.
  initial begin
    if ($test$plusargs("LEARNED")) force tb_top.u_dut.u_regs.ctrl_q = 32'h1;
  end

endmodule

bind tb_top tb_learned_mode u_learned_mode ();
