// AR, R and bank read handshake properties of the AXI read side.
`ifndef SYNTHESIS

module bt_axi_read_checker
  import bt_pkg::*;
(
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic [NUM_BANKS-1:0]                                   rd_valid,
    input logic [NUM_BANKS-1:0]                                   rd_ready,
    input logic [NUM_BANKS-1:0][LINE_ADDR_W-1:0]                  rd_line,
    input logic [NUM_BANKS-1:0][ RD_ENTRY_W-1:0]                  rd_entry,
    input logic [NUM_BANKS-1:0][AWR_ENTRIES-1:0]                  write_line_valid,
    input logic [NUM_BANKS-1:0][AWR_ENTRIES-1:0][LINE_ADDR_W-1:0] write_line,
    input logic                                                   ar_hold,
    input logic                                                   m_axi_arvalid,
    input logic                                                   m_axi_arready,
    input logic [ AXI_ID_W-1:0]                                   m_axi_arid,
    input logic [   ADDR_W-1:0]                                   m_axi_araddr,
    input logic                                                   m_axi_rvalid,
    input logic                                                   m_axi_rready,
    input logic [ AXI_ID_W-1:0]                                   m_axi_rid,
    input logic                                                   m_axi_rlast
);

  // BANK READS
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    a_rd_held :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rd_valid[bank] && !rd_ready[bank] |=> rd_valid[bank] &&
                     $stable(
        rd_line[bank]
    ) && $stable(
        rd_entry[bank]
    ));

    a_rd_entry_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rd_valid[bank] |-> int'(rd_entry[bank]) <= REFETCH_ENTRY);
  end

  // WRITE ORDER
  // The hold is only a safety net, because the banks keep a read behind its line's write.
  a_hold_never_used :
  assert property (@(posedge clk) disable iff (!rst_n) !ar_hold);

  logic write_match;

  always_comb begin
    write_match = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int entry = 0; entry < AWR_ENTRIES; entry++) begin
        write_match = write_match || (write_line_valid[bank][entry] &&
                      write_line[bank][entry] == m_axi_araddr[ADDR_W-1:OFFSET_W]);
      end
    end
  end

  a_no_read_of_written_line :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_arvalid && m_axi_arready |-> !write_match);

  // AR
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ));

  // R BEATS
  // Every ID receives beat 0 without last and then beat 1 with last.
  logic [(1<<AXI_ID_W)-1:0] first_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_seen_q <= '0;
    end else if (m_axi_rvalid && m_axi_rready) begin
      first_seen_q[m_axi_rid] <= !m_axi_rlast;
    end
  end

  a_r_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_rvalid && m_axi_rready |-> first_seen_q[m_axi_rid] == m_axi_rlast);

  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_rready && !m_axi_arvalid);

endmodule

bind bt_axi_read bt_axi_read_checker u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .rd_valid        (rd_valid),
    .rd_ready        (rd_ready),
    .rd_line         (rd_line),
    .rd_entry        (rd_entry),
    .write_line_valid(write_line_valid),
    .write_line      (write_line),
    .ar_hold         (ar_hold),
    .m_axi_arvalid   (m_axi_arvalid),
    .m_axi_arready   (m_axi_arready),
    .m_axi_arid      (m_axi_arid),
    .m_axi_araddr    (m_axi_araddr),
    .m_axi_rvalid    (m_axi_rvalid),
    .m_axi_rready    (m_axi_rready),
    .m_axi_rid       (m_axi_rid),
    .m_axi_rlast     (m_axi_rlast)
);

`endif
