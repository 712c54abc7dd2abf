// Event crossbar from the four banks to the four slices, round robin over the banks per slice.
module bt_place_xbar
  import bt_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic         [NUM_BANKS-1:0] bank_valid,
    output logic         [NUM_BANKS-1:0] bank_ready,
    input  place_event_t [NUM_BANKS-1:0] bank_event,

    output logic         [NUM_CORES-1:0] slice_valid,
    input  logic         [NUM_CORES-1:0] slice_ready,
    output place_event_t [NUM_CORES-1:0] slice_event
);

  // OFFERS
  logic [NUM_CORES-1:0][NUM_BANKS-1:0] offer;
  logic [NUM_CORES-1:0][NUM_BANKS-1:0] chosen;

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        offer[core][bank] = bank_valid[bank]
            && bank_event[bank].sig_index[SIG_INDEX_W-1-:CORE_W] == CORE_W'(core);
      end
    end
  end

  // SELECTION
  // The priority of a slice moves past the bank it took, so a bank that offers to the slice
  // every cycle cannot hold the others back.
  logic [NUM_CORES-1:0][BANK_W-1:0] chosen_index;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_slice
    bt_rr_arbiter #(
        .N(NUM_BANKS)
    ) u_arbiter (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (offer[core]),
        .advance    (slice_ready[core]),
        .grant      (chosen[core]),
        .grant_index(chosen_index[core]),
        .grant_valid(slice_valid[core])
    );
  end

  // SLICE SIDE
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      slice_event[core] = slice_valid[core] ? bank_event[chosen_index[core]] : '0;
    end
  end

  // BANK SIDE
  always_comb begin
    bank_ready = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (slice_ready[core]) bank_ready |= chosen[core];
    end
  end

endmodule
