// Handshake and completion properties of the maintenance sequencer.
`ifndef SYNTHESIS

module bt_maint_checker
  import bt_pkg::*;
#(
    parameter int POSITION_W = 14,
    parameter int PENDING_W  = 8
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        start,
    input logic                                        busy,
    input logic                                        done,
    input logic                                        flush,
    input logic      [  NUM_BANKS-1:0]                 op_valid,
    input logic      [  NUM_BANKS-1:0]                 op_ready,
    input logic      [  NUM_BANKS-1:0]                 op_done,
    input maint_op_e                                   op,
    input logic      [  NUM_BANKS-1:0][POSITION_W-1:0] position,
    input logic      [LINE_ADDR_W-1:0]                 line,
    input logic      [  NUM_BANKS-1:0][ PENDING_W-1:0] pending
);

  // COMMAND
  a_start_raises_busy :
  assert property (@(posedge clk) disable iff (!rst_n) start && !busy |=> busy);

  // In the first cycle after a reset the previous cycle shows the state from before the reset,
  // so properties that look back also require rst_n in the previous cycle.
  a_done_ends_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done && $past(
      rst_n
  ) |-> !busy && $past(
      busy
  ));

  a_busy_falls_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) busy && !start ##1 !busy |-> done);

  a_done_single :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  a_flush_op :
  assert property (@(posedge clk) disable iff (!rst_n) busy && flush |-> op == MAINT_CLEAN_INV_SET_WAY);

  // BANK HANDSHAKES
  // An offer stays up with the same operation until the bank takes it, and nothing is offered
  // or outstanding once the sequencer is idle.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    a_offer_held :
    assert property (@(posedge clk) disable iff (!rst_n)
                     op_valid[bank] && !op_ready[bank] |=> op_valid[bank] && $stable(
        op
    ) && $stable(
        position[bank]
    ) && $stable(
        line
    ));

    a_offer_only_busy :
    assert property (@(posedge clk) disable iff (!rst_n) op_valid[bank] |-> busy);

    a_done_needs_pending :
    assert property (@(posedge clk) disable iff (!rst_n) op_done[bank] |-> pending[bank] != '0);

    a_pending_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n) pending[bank] != '1);

    a_idle_empty :
    assert property (@(posedge clk) disable iff (!rst_n) !busy |-> pending[bank] == '0);

    a_walk_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
                     flush && op_valid[bank] && op_ready[bank] && position[bank] != '1 |=>
                     position[bank] == $past(
        position[bank]
    ) + POSITION_W'(1));
  end

endmodule

bind bt_maint bt_maint_checker #(
    .POSITION_W(PositionW),
    .PENDING_W (PendingW)
) u_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .start   (cmd.start),
    .busy    (busy),
    .done    (done),
    .flush   (flush_q),
    .op_valid(active_q),
    .op_ready(fire),
    .op_done (op_done),
    .op      (op_q),
    .position(position_q),
    .line    (line_q),
    .pending (pending_q)
);

`endif
