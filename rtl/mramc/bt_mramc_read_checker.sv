// RAM port and response port properties of the MRAM controller read side.
`ifndef SYNTHESIS
module bt_mramc_read_checker #(
    parameter int SLOT_W = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              park_fetch,
    input logic [SLOT_W-1:0] park_fetch_slot,
    input logic              live_parked,
    input logic [SLOT_W-1:0] live_slot,
    input logic              line_fetch,
    input logic [SLOT_W-1:0] line_fetch_slot,
    input logic              forward_park,
    input logic [SLOT_W-1:0] forward_new_slot_q,
    input logic              line_fetch_valid_q,
    input logic              forward_new_q,
    input logic              dec_out_valid
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // SLOT RAMS
  // The register-file macros leave a read and a write of one row in the same cycle undefined.
  a_parked_rows_port :
  assert property (park_fetch && live_parked |-> park_fetch_slot != live_slot)
  else $error("mramc: parked row %0d read as it was written", live_slot);

  a_waiting_lines_port :
  assert property (line_fetch && forward_park |-> line_fetch_slot != forward_new_slot_q)
  else $error("mramc: waiting line %0d read as it was written", forward_new_slot_q);

  // RESPONSE PORT
  // A waiting line leaves the RAM only for a free response port, as nothing holds it after.
  a_line_fetch_port_free :
  assert property (line_fetch_valid_q |-> !dec_out_valid && !forward_new_q)
  else $error("mramc: waiting line read for a busy response port");

endmodule
`endif
