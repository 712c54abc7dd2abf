// Event conservation, forwarding and RAM port rules of one predictor slice.
`ifndef SYNTHESIS
module bt_place_slice_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       init,
    input logic       event_valid,
    input logic       event_ready,
    input logic [5:0] stage_valid,     // issue to write
    input logic       applied,         // write stage leaves
    input logic       forward_needed,  // accumulate stage holds an event that read no RAM
    input logic       forward_found,
    input logic       weight_needed,   // weigh stage holds an event that read no RAM
    input logic       weight_found,
    input logic [1:0] ram_write,
    input logic [1:0] ram_read,
    input logic [1:0] debug_read,
    input logic       update_push,
    input logic       update_full
);

  // EVENT CONSERVATION
  // Accepted events less applied events equals the events in flight, so none is lost or
  // applied twice.
  logic [31:0] accepted_q;
  logic [31:0] applied_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted_q <= '0;
      applied_q  <= '0;
    end else begin
      accepted_q <= accepted_q + 32'(event_valid && event_ready);
      applied_q  <= applied_q + 32'(applied);
    end
  end

  a_events_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) accepted_q - applied_q == 32'($countones(
      stage_valid
  )));

  a_no_event_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) init |-> !event_ready);

  // FORWARDING
  a_forward_found :
  assert property (@(posedge clk) disable iff (!rst_n) forward_needed |-> forward_found);

  a_weight_found :
  assert property (@(posedge clk) disable iff (!rst_n) weight_needed |-> weight_found);

  // RAM PORTS
  for (genvar ram = 0; ram < 2; ram++) begin : g_ram
    a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {ram_write[ram], ram_read[ram], debug_read[ram]}
    ));
  end

  // UPDATE QUEUE
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) update_push |-> !update_full);

endmodule
`endif
