// Maintenance sequencer to bank: set/way and by-address operations run as pipeline passes.
interface bt_maint_if #(
    parameter int SET_W = 10
);
  import bt_pkg::*;

  logic                   op_valid;
  logic                   op_ready;
  maint_op_e              op;
  logic [      SET_W-1:0] set;
  logic [      WAY_W-1:0] way;
  logic [LINE_ADDR_W-1:0] line;
  logic                   op_done;  // every write-back the operation caused has its response

  modport maint(
      output op_valid,
      input op_ready,
      output op,
      output set,
      output way,
      output line,
      input op_done
  );

  modport bank(
      input op_valid,
      output op_ready,
      input op,
      input set,
      input way,
      input line,
      output op_done
  );

endinterface
