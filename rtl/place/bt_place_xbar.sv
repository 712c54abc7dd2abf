// Event crossbar from the four banks to the four slices, lowest bank first for each slice.
module bt_place_xbar
  import bt_pkg::*;
(
    input  logic         [NUM_BANKS-1:0] bank_valid,
    output logic         [NUM_BANKS-1:0] bank_ready,
    input  place_event_t [NUM_BANKS-1:0] bank_event,

    output logic         [NUM_CORES-1:0] slice_valid,
    input  logic         [NUM_CORES-1:0] slice_ready,
    output place_event_t [NUM_CORES-1:0] slice_event
);

  // SELECTION
  logic [NUM_CORES-1:0][NUM_BANKS-1:0] offer;
  logic [NUM_CORES-1:0][NUM_BANKS-1:0] chosen;

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        offer[core][bank] = bank_valid[bank]
            && bank_event[bank].sig_index[SIG_INDEX_W-1-:CORE_W] == CORE_W'(core);
      end
      chosen[core] = offer[core] & ~(offer[core] - 1'b1);
    end
  end

  // SLICE SIDE
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      slice_valid[core] = |offer[core];
      slice_event[core] = '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (chosen[core][bank]) slice_event[core] |= bank_event[bank];
      end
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
