// APB, interrupt and counter properties of the register block.
`ifndef SYNTHESIS

module bt_regs_checker
  import bt_pkg::*;
#(
    parameter int COUNTERS = 16
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               psel,
    input logic                               penable,
    input logic                               pready,
    input logic                               pslverr,
    input logic                               pwrite,
    input logic         [         11:0]       paddr,
    input logic         [         31:0]       pwdata,
    input logic         [         31:0]       int_status_q,
    input logic         [         31:0]       int_enable_q,
    input logic                               irq,
    input bank_events_t [NUM_BANKS-1:0]       bank_events,
    input logic                               counter_write,
    input logic         [          3:0]       counter_index,
    input logic         [ COUNTERS-1:0][63:0] counter_value
);

  localparam longint unsigned EventStep = 16;  // sixteen MRAM line writes in one cycle
  localparam longint unsigned EnergyStep = 64'd1 << 23;

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  a_error_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable);

  a_setup_before_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel && !(penable && pready) |=> psel && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ));

  a_irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(
      |(int_status_q & int_enable_q)
  ));

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    a_mram_writes_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
                     bank_events[bank].mram_writes <= 3'(MRAM_SUBARRAYS));
  end

  // Without a write a counter moves by at most one cycle's events, so a lost or doubled carry
  // between its halves shows as a large step.
  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter
    a_counter_step :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !(counter_write && counter_index == 4'(counter)) |=>
                     counter_value[counter] - $past(
        counter_value[counter]
    ) <= (counter == COUNTERS - 1 ? EnergyStep : EventStep));
  end

endmodule

bind bt_regs bt_regs_checker u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .psel         (psel),
    .penable      (penable),
    .pready       (pready),
    .pslverr      (pslverr),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .int_status_q (int_status_q),
    .int_enable_q (int_enable_q),
    .irq          (irq),
    .bank_events  (bank_events),
    .counter_write(counter_write),
    .counter_index(word[4:1]),
    .counter_value(counter_value)
);

`endif
