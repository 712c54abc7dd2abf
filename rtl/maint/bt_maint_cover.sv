// Cover points of the maintenance operations the sequencer accepts.
`ifndef SYNTHESIS
module bt_maint_cover
  import bt_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    // The command is bound whole, and the points read its start, operation and flush bits.
    /* verilator lint_off UNUSEDSIGNAL */
    input maint_cmd_t cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       accept,
    input logic       done
);

  logic single;

  assign single = accept && !cmd.flush_all;

  // OPERATIONS
  c_clean_set_way :
  cover property (@(posedge clk) disable iff (!rst_n) single && cmd.op == MAINT_CLEAN_SET_WAY);
  c_clean_invalidate_set_way :
  cover property (@(posedge clk) disable iff (!rst_n) single && cmd.op == MAINT_CLEAN_INV_SET_WAY);
  c_invalidate_set_way :
  cover property (@(posedge clk) disable iff (!rst_n) single && cmd.op == MAINT_INVALIDATE_SET_WAY);
  c_clean_address :
  cover property (@(posedge clk) disable iff (!rst_n) single && cmd.op == MAINT_CLEAN_ADDR);
  c_clean_invalidate_address :
  cover property (@(posedge clk) disable iff (!rst_n) single && cmd.op == MAINT_CLEAN_INV_ADDR);
  c_flush_all :
  cover property (@(posedge clk) disable iff (!rst_n) accept && cmd.flush_all);

  // BUSY AND DONE
  c_refused :
  cover property (@(posedge clk) disable iff (!rst_n) cmd.start && !accept);
  c_done :
  cover property (@(posedge clk) disable iff (!rst_n) done);

endmodule
`endif
