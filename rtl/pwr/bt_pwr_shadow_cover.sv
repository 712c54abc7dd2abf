// Cover points of the tag-shadow checkpoint and restore of one bank.
`ifndef SYNTHESIS
module bt_pwr_shadow_cover (
    input logic clk,
    input logic rst_n,

    // shadow phases
    input logic wake_decide,
    input logic restore,
    input logic validity,
    input logic checkpoint,
    input logic finish,
    input logic sealed,
    input logic failed,
    input logic drain,
    input logic ready,
    input logic restore_error
);

  // WAKE
  c_wake_empty :
  cover property (@(posedge clk) disable iff (!rst_n) wake_decide ##1 ready);
  c_restore :
  cover property (@(posedge clk) disable iff (!rst_n) restore);
  c_restore_error :
  cover property (@(posedge clk) disable iff (!rst_n) restore_error);

  // CHECKPOINT
  c_validity :
  cover property (@(posedge clk) disable iff (!rst_n) validity);
  c_checkpoint :
  cover property (@(posedge clk) disable iff (!rst_n) checkpoint);
  c_finish :
  cover property (@(posedge clk) disable iff (!rst_n) finish);
  c_sealed :
  cover property (@(posedge clk) disable iff (!rst_n) sealed);
  c_failed :
  cover property (@(posedge clk) disable iff (!rst_n) failed);
  c_drain :
  cover property (@(posedge clk) disable iff (!rst_n) drain);

endmodule
`endif
