// AW, W, B and bank write handshake properties of the AXI write side.
`ifndef SYNTHESIS

module bt_axi_write_checker
  import bt_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_n,
    input logic [ NUM_BANKS-1:0]                            wr_valid,
    input logic [ NUM_BANKS-1:0]                            wr_ready,
    input logic [ NUM_BANKS-1:0][          LINE_ADDR_W-1:0] wr_line,
    input logic [ NUM_BANKS-1:0][                      1:0] buffer_count_q,
    input logic [ NUM_BANKS-1:0][                      1:0] sent_q,
    input logic [ NUM_BANKS-1:0][$clog2(AWR_ENTRIES+1)-1:0] track_count_q,
    input logic                                             m_axi_awvalid,
    input logic                                             m_axi_awready,
    input logic [  AXI_ID_W-1:0]                            m_axi_awid,
    input logic [    ADDR_W-1:0]                            m_axi_awaddr,
    input logic                                             m_axi_wvalid,
    input logic                                             m_axi_wready,
    input logic [AXI_DATA_W-1:0]                            m_axi_wdata,
    input logic                                             m_axi_wlast,
    input logic                                             m_axi_bvalid,
    input logic                                             m_axi_bready,
    input logic [  AXI_ID_W-1:0]                            m_axi_bid
);

  // BANK WRITES
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    a_wr_held :
    assert property (@(posedge clk) disable iff (!rst_n)
                     wr_valid[bank] && !wr_ready[bank] |=> wr_valid[bank] &&
                     $stable(
        wr_line[bank]
    ));

    a_sent_within_buffer :
    assert property (@(posedge clk) disable iff (!rst_n) sent_q[bank] <= buffer_count_q[bank]);

    a_buffer_within_tracking :
    assert property (@(posedge clk) disable iff (!rst_n)
                     int'(buffer_count_q[bank]) <= int'(track_count_q[bank]));

    a_b_expected :
    assert property (@(posedge clk) disable iff (!rst_n)
                     m_axi_bvalid && m_axi_bready && int'(m_axi_bid[RD_ENTRY_W+:BANK_W]) == bank
                     |-> track_count_q[bank] != '0);
  end

  // AW AND W
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ));

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));

  a_bid_entry_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_bvalid |-> m_axi_bid[RD_ENTRY_W-1:0] == '0);

  // Two beats per line, and never more W lines than AWs.
  logic       w_beat_q;
  logic [4:0] w_ahead_q;  // AWs accepted minus W lines completed

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_beat_q  <= 1'b0;
      w_ahead_q <= '0;
    end else begin
      if (m_axi_wvalid && m_axi_wready) begin
        w_beat_q <= !w_beat_q;
      end
      w_ahead_q <= w_ahead_q + 5'(m_axi_awvalid && m_axi_awready) -
                   5'(m_axi_wvalid && m_axi_wready && m_axi_wlast);
    end
  end

  a_w_beat_count :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wlast == w_beat_q);

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_wvalid && m_axi_wready && m_axi_wlast |->
                   w_ahead_q != '0 || (m_axi_awvalid && m_axi_awready));

endmodule

bind bt_axi_write bt_axi_write_checker u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .wr_valid      (wr_valid),
    .wr_ready      (wr_ready),
    .wr_line       (wr_line),
    .buffer_count_q(buffer_count_q),
    .sent_q        (sent_q),
    .track_count_q (track_count_q),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_awid    (m_axi_awid),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_bid     (m_axi_bid)
);

`endif
