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
    input logic         [ COUNTERS-1:0][63:0] counter_value,
    input err_report_t  [NUM_BANKS-1:0]       err_report,
    input logic                               err_clear,
    input logic                               err_logged_q,
    input err_report_t                        err_first_q,
    input logic         [         15:0]       err_count_q,
    input logic                               err_overflow_q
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

  // In the first cycle after a reset the previous cycle shows the state from before the reset,
  // so properties that look back also require rst_n in the previous cycle.
  a_irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == $past(
      |(int_status_q & int_enable_q)
  ));

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    a_mram_writes_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
                     bank_events[bank].mram_writes <= 3'(MRAM_SUBARRAYS));

    a_mram_reads_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
                     bank_events[bank].mram_reads <= 3'(MRAM_SUBARRAYS));

    a_report_kind_known :
    assert property (@(posedge clk) disable iff (!rst_n)
                     err_report[bank].valid |-> err_report[bank].kind != err_type_e'(2'd3));
  end

  // ERROR LOG
  // Only a clear takes the first error or a count back.
  a_first_error_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   err_logged_q && !err_clear |=> err_logged_q && $stable(
      err_first_q
  ));

  a_count_never_falls :
  assert property (@(posedge clk) disable iff (!rst_n) !err_clear |=> err_count_q >= $past(
      err_count_q
  ) && (err_overflow_q || !$past(
      err_overflow_q
  )));

  a_overflow_at_full_count :
  assert property (@(posedge clk) disable iff (!rst_n) err_overflow_q |-> err_count_q == '1);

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
    .clk           (clk),
    .rst_n         (rst_n),
    .psel          (psel),
    .penable       (penable),
    .pready        (pready),
    .pslverr       (pslverr),
    .pwrite        (pwrite),
    .paddr         (paddr),
    .pwdata        (pwdata),
    .int_status_q  (int_status_q),
    .int_enable_q  (int_enable_q),
    .irq           (irq),
    .bank_events   (bank_events),
    .counter_write (counter_write),
    .counter_index (word[4:1]),
    .counter_value (counter_value),
    .err_report    (err_report),
    .err_clear     (err_clear),
    .err_logged_q  (err_logged_q),
    .err_first_q   (err_first_q),
    .err_count_q   (err_count_q),
    .err_overflow_q(err_overflow_q)
);

`endif
