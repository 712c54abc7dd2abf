// Event handshake and crossbar rules of the predictor.
`ifndef SYNTHESIS
module bt_place_checker
  import bt_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic         [NUM_BANKS-1:0] bank_valid,
    input logic         [NUM_BANKS-1:0] bank_ready,
    input place_event_t [NUM_BANKS-1:0] bank_event,
    input logic         [NUM_CORES-1:0] slice_valid,
    input logic         [NUM_CORES-1:0] slice_ready
);

  logic [NUM_CORES-1:0][NUM_BANKS-1:0] taken;
  logic [NUM_CORES-1:0][NUM_BANKS-1:0] offered;

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        offered[core][bank] = bank_valid[bank]
            && bank_event[bank].sig_index[SIG_INDEX_W-1-:CORE_W] == CORE_W'(core);
        taken[core][bank] = offered[core][bank] && bank_ready[bank];
      end
    end
  end

  // BANK HANDSHAKES
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    a_event_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_valid[bank] && !bank_ready[bank] |=> bank_valid[bank] && $stable(
        bank_event[bank]
    ));

    a_ready_with_valid :
    assert property (@(posedge clk) disable iff (!rst_n) bank_ready[bank] |-> bank_valid[bank]);
  end

  // SLICE ORDER
  // Every taken event goes to exactly one slice, one a cycle for each slice. A slice starts its
  // search at the bank after the one it took last and passes over no bank offering to it.
  logic [NUM_CORES-1:0][BANK_W-1:0] first_q;
  logic [NUM_CORES-1:0][NUM_BANKS-1:0] passed;

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      passed[core] = '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (taken[core][bank]) begin
          for (int step = 0; step < NUM_BANKS; step++) begin
            if (BANK_W'(step) < BANK_W'(bank) - first_q[core]) begin
              passed[core][first_q[core]+BANK_W'(step)] = 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_q <= '0;
    end else begin
      for (int core = 0; core < NUM_CORES; core++) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (taken[core][bank]) first_q[core] <= BANK_W'(bank) + 1'b1;
        end
      end
    end
  end

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_slice
    a_one_event_per_slice :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(taken[core]));

    a_slice_handshake :
    assert property (@(posedge clk) disable iff (!rst_n)
        (|taken[core]) == (slice_valid[core] && slice_ready[core]));

    a_round_robin :
    assert property (@(posedge clk) disable iff (!rst_n) (passed[core] & offered[core]) == '0);
  end

endmodule
`endif
