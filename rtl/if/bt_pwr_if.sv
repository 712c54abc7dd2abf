// Bank to power sequencer: idle status, way-pair drain and quiesce.
interface bt_pwr_if;
  import bt_pkg::*;

  // Tied off in bt_l2 until the power sequencer is built.
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-but-set-variable"
  logic                  bank_idle;
  logic [SRAM_PAIRS-1:0] pair_off_req;  // leave allocation, drain, then report off
  logic [SRAM_PAIRS-1:0] pair_off;
  logic                  quiesce_req;  // stop taking requests and finish what is in flight
  logic                  quiesced;
`pragma diagnostic pop

  modport bank(
      output bank_idle,
      input pair_off_req,
      output pair_off,
      input quiesce_req,
      output quiesced
  );

  modport pwr(
      input bank_idle,
      output pair_off_req,
      input pair_off,
      output quiesce_req,
      input quiesced
  );

endinterface
