// MRAM controller unit test at the reduced size of 64 sets per bank.
module tb_mramc_small;

  tb_mramc #(.SETS(64)) u_test ();

endmodule
