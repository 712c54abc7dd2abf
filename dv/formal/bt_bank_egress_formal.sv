// Per-core order of a bank's responses and snoops through bt_bank_egress, with late data.
module bt_bank_egress_formal
  import bt_pkg::*;
  import bt_bank_pkg::*;
(
    input logic                              clk,
    input egress_alloc_t [    NUM_CORES-1:0] alloc_first,
    input egress_alloc_t [    NUM_CORES-1:0] alloc_second,
    input logic          [    NUM_CORES-1:0] sram_hold,
    input logic                              mram_valid,
    input logic          [    NUM_CORES-1:0] mram_core_select,
    input logic          [EGRESS_SLOT_W-1:0] mram_slot,
    input logic                              mram_hold,
    input logic                              late_valid,
    input logic          [    NUM_CORES-1:0] late_core_select,
    input logic          [EGRESS_SLOT_W-1:0] late_slot,
    input logic          [    NUM_CORES-1:0] msg_ready
);

  localparam int COUNT_W = EGRESS_SLOT_W + 1;

  // RESET
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  // UNIT
  logic [NUM_CORES-1:0] msg_valid;
  core_msg_t [NUM_CORES-1:0] msg;
  logic [NUM_CORES-1:0][EGRESS_SLOT_W:0] free_count;

  bt_bank_egress u_egress (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_first     (alloc_first),
      .alloc_second    (alloc_second),
      .sram_data       ('0),
      .sram_poison     (1'b0),
      .sram_hold       (sram_hold),
      .mram_valid      (mram_valid),
      .mram_core_select(mram_core_select),
      .mram_slot       (mram_slot),
      .mram_data       ('0),
      .mram_poison     (1'b0),
      .mram_hold       (mram_hold),
      .late_valid      (late_valid),
      .late_core_select(late_core_select),
      .late_slot       (late_slot),
      .late_data       ('0),
      .late_poison     (1'b0),
      .msg_valid       (msg_valid),
      .msg             (msg),
      .msg_ready       (msg_ready),
      .free_count      (free_count),
      .next_slot       ()
  );

  // NUMBERED MESSAGES
  // A core's messages carry their number in its stream in the ID field, which the unit only
  // copies. Message k sits in slot k mod EGRESS_DEPTH, so the waits are kept by slot.
  logic [NUM_CORES-1:0][REQ_ID_W-1:0] pushed_q;
  logic [NUM_CORES-1:0][REQ_ID_W-1:0] popped_q;
  logic [NUM_CORES-1:0][EGRESS_DEPTH-1:0] wait_mram_q;
  logic [NUM_CORES-1:0][EGRESS_DEPTH-1:0] wait_late_q;
  logic [NUM_CORES-1:0][EGRESS_DEPTH-1:0] wait_sram_q;
  logic [NUM_CORES-1:0] sram_first_q;
  logic [NUM_CORES-1:0][EGRESS_SLOT_W-1:0] sram_first_slot_q;
  logic [NUM_CORES-1:0] pop;

  assign pop = msg_valid & msg_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed_q <= '0;
      popped_q <= '0;
      wait_mram_q <= '0;
      wait_late_q <= '0;
      wait_sram_q <= '0;
      sram_first_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        logic [EGRESS_SLOT_W-1:0] first_slot;
        logic [EGRESS_SLOT_W-1:0] second_slot;
        first_slot  = pushed_q[c][EGRESS_SLOT_W-1:0];
        second_slot = first_slot + EGRESS_SLOT_W'(alloc_first[c].valid);
        pushed_q[c] <= pushed_q[c] + REQ_ID_W'(alloc_first[c].valid)
            + REQ_ID_W'(alloc_second[c].valid);
        popped_q[c] <= popped_q[c] + REQ_ID_W'(pop[c]);
        if (mram_valid && mram_core_select[c]) begin
          wait_mram_q[c][mram_slot] <= 1'b0;
          if (mram_hold) wait_late_q[c][mram_slot] <= 1'b1;
        end
        if (late_valid && late_core_select[c]) wait_late_q[c][late_slot] <= 1'b0;

        // The SRAM line of a P4 allocation comes in the next cycle, and a held reply then
        // waits for the refetch.
        wait_sram_q[c] <= '0;
        sram_first_q[c] <= alloc_first[c].valid && alloc_first[c].source == DATA_SRAM;
        sram_first_slot_q[c] <= first_slot;
        if (sram_first_q[c] && sram_hold[c]) wait_late_q[c][sram_first_slot_q[c]] <= 1'b1;
        if (alloc_first[c].valid) begin
          wait_mram_q[c][first_slot] <= alloc_first[c].source == DATA_MRAM;
          wait_sram_q[c][first_slot] <= alloc_first[c].source == DATA_SRAM;
          wait_late_q[c][first_slot] <= 1'b0;
        end
        if (alloc_second[c].valid) begin
          wait_mram_q[c][second_slot] <= alloc_second[c].source == DATA_MRAM;
          wait_sram_q[c][second_slot] <= alloc_second[c].source == DATA_SRAM;
          wait_late_q[c][second_slot] <= 1'b0;
        end
      end
    end
  end

  // BANK CONTRACT
  // P0 reserves the entries before P4 allocates them, and the MRAM controller and the refetch
  // entry return data only for a message that waits for it. A message whose SRAM data waits
  // for a refetch is a response, so only the first allocation of the P5 pass can hold.
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    a_room :
    assume property (@(posedge clk) !rst_n || int'(alloc_first[c].valid)
                     + int'(alloc_second[c].valid) <= int'(free_count[c]));
    a_numbered :
    assume property (@(posedge clk) (!alloc_first[c].valid || alloc_first[c].msg.id == pushed_q[c])
                     && (!alloc_second[c].valid || alloc_second[c].msg.id == pushed_q[c]
                         + REQ_ID_W'(alloc_first[c].valid)));
    a_mram_expected :
    assume property (@(posedge clk) !rst_n || !mram_valid || !mram_core_select[c]
                     || wait_mram_q[c][mram_slot]);
    a_late_expected :
    assume property (@(posedge clk) !rst_n || !late_valid || !late_core_select[c]
                     || (wait_late_q[c][late_slot] && !wait_mram_q[c][late_slot]));
    a_hold_first :
    assume property (@(posedge clk) !sram_hold[c] || sram_first_q[c]);
    a_source_known :
    assume property (@(posedge clk) alloc_first[c].source inside {DATA_NONE, DATA_SRAM, DATA_MRAM}
                     && alloc_second[c].source inside {DATA_NONE, DATA_SRAM, DATA_MRAM});
  end

  // PROPERTIES
  // Every message leaves once, in allocation order, and only after its data is in.
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_check
    p_order :
    assert property (@(posedge clk) !rst_n || !pop[c] || msg[c].id == popped_q[c]);
    p_data_in :
    assert property (@(posedge clk) !rst_n || !msg_valid[c]
                     || (!wait_mram_q[c][popped_q[c][EGRESS_SLOT_W-1:0]]
                         && !wait_late_q[c][popped_q[c][EGRESS_SLOT_W-1:0]]));
    p_count :
    assert property (@(posedge clk) !rst_n || REQ_ID_W'(EGRESS_DEPTH) - REQ_ID_W'(free_count[c])
                     == pushed_q[c] - popped_q[c]);
    p_no_empty_pop :
    assert property (@(posedge clk) !rst_n || !msg_valid[c] || pushed_q[c] != popped_q[c]);
  end


  // INDUCTION INVARIANTS
  // Message k of a core sits in slot k mod EGRESS_DEPTH, and a slot waits for data exactly
  // while the message in it does, which makes the properties provable by induction.
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core_state
    p_sram_pending :
    assert property (@(posedge clk) !rst_n
                     || ((!u_egress.sram_first[c] || wait_sram_q[c][u_egress.sram_first_slot[c]])
                         && (!u_egress.sram_second[c]
                             || wait_sram_q[c][u_egress.sram_second_slot[c]])
                         && (!u_egress.sram_first[c] || !u_egress.sram_second[c]
                             || u_egress.sram_second_slot[c]
                             == u_egress.sram_first_slot[c] + EGRESS_SLOT_W'(1))
                         && u_egress.sram_first[c] == sram_first_q[c]
                         && (!sram_first_q[c]
                             || u_egress.sram_first_slot[c] == sram_first_slot_q[c])));
    p_pointers :
    assert property (@(posedge clk) !rst_n
                     || (u_egress.read_ptr[c] == popped_q[c][EGRESS_SLOT_W-1:0]
                         && u_egress.write_ptr[c] == pushed_q[c][EGRESS_SLOT_W-1:0]
                         && int'(u_egress.count[c]) <= EGRESS_DEPTH
                         && REQ_ID_W'(u_egress.count[c]) == pushed_q[c] - popped_q[c]));
    for (genvar k = 0; k < EGRESS_DEPTH; k++) begin : g_slot
      logic live;
      assign live = EGRESS_SLOT_W'(k) - u_egress.read_ptr[c] < EGRESS_SLOT_W'(u_egress.count[c])
          || int'(u_egress.count[c]) == EGRESS_DEPTH;
      p_slot_message :
      assert property (@(posedge clk) !rst_n || !live
                       || (u_egress.entry[c][k].id[EGRESS_SLOT_W-1:0] == EGRESS_SLOT_W'(k)
                           && u_egress.entry[c][k].id - popped_q[c] < pushed_q[c] - popped_q[c]));
      p_slot_ready :
      assert property (@(posedge clk) !rst_n || !live || u_egress.data_ready[c][k]
                       == !(wait_mram_q[c][k] || wait_late_q[c][k] || wait_sram_q[c][k]));
      p_slot_idle :
      assert property (@(posedge clk) !rst_n || live
                       || (!wait_mram_q[c][k] && !wait_late_q[c][k] && !wait_sram_q[c][k]));
      p_wait_one :
      assert property (@(posedge clk) !rst_n || (32'(wait_mram_q[c][k]) + 32'(wait_late_q[c][k])
                                                 + 32'(wait_sram_q[c][k])) <= 1);
      p_sram_slot :
      assert property (@(posedge clk) !rst_n || !wait_sram_q[c][k]
                       || ((u_egress.sram_first[c] && u_egress.sram_first_slot[c]
                            == EGRESS_SLOT_W'(k)) || (u_egress.sram_second[c]
                            && u_egress.sram_second_slot[c] == EGRESS_SLOT_W'(k))));
    end
  end
endmodule
