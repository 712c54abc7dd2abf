// Flat-port view of bt_maint for the equivalence proofs, with reset in the first cycle.
module bt_maint_flat
  import bt_pkg::*;
#(
    parameter int SETS_PER_BANK = DEFAULT_SETS_PER_BANK,
    parameter int SET_W         = $clog2(SETS_PER_BANK)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  cmd_start,
    input  logic [          2:0]                  cmd_op,
    input  logic                                  cmd_flush_all,
    input  logic [   ADDR_W-1:0]                  cmd_addr,
    input  logic [   BANK_W-1:0]                  cmd_bank,
    input  logic [          9:0]                  cmd_set,
    input  logic [    WAY_W-1:0]                  cmd_way,
    input  logic [NUM_BANKS-1:0]                  op_ready,
    input  logic [NUM_BANKS-1:0]                  op_done,
    output logic [NUM_BANKS-1:0]                  op_valid,
    output logic [NUM_BANKS-1:0][            2:0] op,
    output logic [NUM_BANKS-1:0][      SET_W-1:0] set,
    output logic [NUM_BANKS-1:0][      WAY_W-1:0] way,
    output logic [NUM_BANKS-1:0][LINE_ADDR_W-1:0] line,
    output logic                                  busy,
    output logic                                  done
);

  // RESET FIRST
  // The flop starts at zero, so bt_maint is reset in the first cycle whatever rst_n does. The
  // state before that reset is arbitrary and differs between gold and gate, so the outputs are
  // held at zero in that one cycle.
  logic       reset_seen = 1'b0;
  logic       unit_rst_n;
  maint_cmd_t cmd;
  logic       unit_busy;
  logic       unit_done;

  always_ff @(posedge clk) reset_seen <= 1'b1;

  assign unit_rst_n = rst_n && reset_seen;

  assign cmd.start = cmd_start;
  assign cmd.op = maint_op_e'(cmd_op);
  assign cmd.flush_all = cmd_flush_all;
  assign cmd.addr = cmd_addr;
  assign cmd.bank = cmd_bank;
  assign cmd.set = cmd_set;
  assign cmd.way = cmd_way;

  // UNIT
  bt_maint_if #(.SET_W(SET_W)) maint_if[NUM_BANKS] ();

  bt_maint #(
      .SETS_PER_BANK(SETS_PER_BANK)
  ) u_maint (
      .clk     (clk),
      .rst_n   (unit_rst_n),
      .cmd     (cmd),
      .maint_if(maint_if),
      .busy    (unit_busy),
      .done    (unit_done)
  );

  // FLAT PORTS
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign maint_if[bank].op_ready = op_ready[bank];
    assign maint_if[bank].op_done = op_done[bank];
    assign op_valid[bank] = reset_seen && maint_if[bank].op_valid;
    assign op[bank] = reset_seen ? maint_if[bank].op : '0;
    assign set[bank] = reset_seen ? maint_if[bank].set : '0;
    assign way[bank] = reset_seen ? maint_if[bank].way : '0;
    assign line[bank] = reset_seen ? maint_if[bank].line : '0;
  end

  assign busy = reset_seen && unit_busy;
  assign done = reset_seen && unit_done;

endmodule
