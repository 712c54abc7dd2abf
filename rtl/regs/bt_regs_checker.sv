// APB and interrupt properties of the register block.
`ifndef SYNTHESIS

module bt_regs_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pready,
    input logic        pslverr,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [31:0] int_status_q,
    input logic [31:0] int_enable_q,
    input logic        irq
);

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

endmodule

bind bt_regs bt_regs_checker u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .psel        (psel),
    .penable     (penable),
    .pready      (pready),
    .pslverr     (pslverr),
    .pwrite      (pwrite),
    .paddr       (paddr),
    .pwdata      (pwdata),
    .int_status_q(int_status_q),
    .int_enable_q(int_enable_q),
    .irq         (irq)
);

`endif
