// Power sequencer unit test at 16 sets per bank, where records are 512 bits.
module tb_pwr_small;

  tb_pwr #(.SETS(16)) u_test ();

endmodule
