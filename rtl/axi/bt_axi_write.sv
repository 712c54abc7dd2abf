// AXI write side: per-bank line buffers, AW arbitration, W beats in AW order and B routing.
module bt_axi_write
  import bt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable, // out of reset and initialized

    // BANK WRITES
    input  logic [NUM_BANKS-1:0]                  wr_valid,
    output logic [NUM_BANKS-1:0]                  wr_ready,
    input  logic [NUM_BANKS-1:0][LINE_ADDR_W-1:0] wr_line,
    input  logic [NUM_BANKS-1:0][     LINE_W-1:0] wr_data,
    input  logic [NUM_BANKS-1:0]                  wr_poison,
    output logic [NUM_BANKS-1:0]                  wr_done,
    output logic [NUM_BANKS-1:0]                  wr_error,
    output logic                                  write_error, // any BRESP error

    // LINES WITH A WRITE IN FLIGHT
    output logic [NUM_BANKS-1:0][AWR_ENTRIES-1:0]                  write_line_valid,
    output logic [NUM_BANKS-1:0][AWR_ENTRIES-1:0][LINE_ADDR_W-1:0] write_line,

    // AW, W AND B
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [    AXI_ID_W-1:0] m_axi_awid,
    output logic [      ADDR_W-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic [             3:0] m_axi_awcache,
    output logic [             2:0] m_axi_awprot,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    output logic [             0:0] m_axi_wuser,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    // Only the bank field of BID routes a response, because AWID has a zero entry field.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [    AXI_ID_W-1:0] m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [             1:0] m_axi_bresp
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam int BufferDepth = 2;  // lines per bank between wr_ready and W
  localparam int TrackW = $clog2(AWR_ENTRIES);
  localparam int TrackCountW = $clog2(AWR_ENTRIES + 1);
  localparam int OrderDepth = NUM_BANKS * BufferDepth;

  // LINE BUFFERS
  // Two lines per bank. sent_q counts the buffered lines whose AW is already out, so the
  // next AW of a bank names the line after them.
  logic [NUM_BANKS-1:0][BufferDepth-1:0][LINE_ADDR_W-1:0] buffer_line_q;
  logic [NUM_BANKS-1:0][BufferDepth-1:0][     LINE_W-1:0] buffer_data_q;
  logic [NUM_BANKS-1:0][BufferDepth-1:0]                  buffer_poison_q;
  logic [NUM_BANKS-1:0]                                   buffer_head_q;
  logic [NUM_BANKS-1:0]                                   buffer_tail_q;
  logic [NUM_BANKS-1:0][            1:0]                  buffer_count_q;
  logic [NUM_BANKS-1:0][            1:0]                  sent_q;
  logic [NUM_BANKS-1:0]                                   take;
  logic [NUM_BANKS-1:0]                                   release_line;
  logic [NUM_BANKS-1:0]                                   aw_issue;

  // WRITE TRACKING
  // Every taken line stays listed until its B, which returns in order for the bank.
  logic [NUM_BANKS-1:0][AWR_ENTRIES-1:0][LINE_ADDR_W-1:0] track_line_q;
  logic [NUM_BANKS-1:0][AWR_ENTRIES-1:0]                  track_valid_q;
  logic [NUM_BANKS-1:0][     TrackW-1:0]                  track_head_q;
  logic [NUM_BANKS-1:0][     TrackW-1:0]                  track_tail_q;
  logic [NUM_BANKS-1:0][TrackCountW-1:0]                  track_count_q;
  logic [NUM_BANKS-1:0]                                   b_done;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      wr_ready[bank] = enable && int'(buffer_count_q[bank]) != BufferDepth &&
                       int'(track_count_q[bank]) != AWR_ENTRIES;
      take[bank] = wr_valid[bank] && wr_ready[bank];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_head_q  <= '0;
      buffer_tail_q  <= '0;
      buffer_count_q <= '0;
      sent_q         <= '0;
      track_valid_q  <= '0;
      track_head_q   <= '0;
      track_tail_q   <= '0;
      track_count_q  <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (take[bank]) begin
          buffer_tail_q[bank] <= !buffer_tail_q[bank];
          track_valid_q[bank][track_tail_q[bank]] <= 1'b1;
          track_tail_q[bank] <= track_tail_q[bank] + 1'b1;
        end
        if (release_line[bank]) begin
          buffer_head_q[bank] <= !buffer_head_q[bank];
        end
        buffer_count_q[bank] <= buffer_count_q[bank] + 2'(take[bank]) - 2'(release_line[bank]);
        sent_q[bank] <= sent_q[bank] + 2'(aw_issue[bank]) - 2'(release_line[bank]);
        if (b_done[bank]) begin
          track_valid_q[bank][track_head_q[bank]] <= 1'b0;
          track_head_q[bank] <= track_head_q[bank] + 1'b1;
        end
        track_count_q[bank] <= track_count_q[bank] + TrackCountW'(take[bank]) -
                               TrackCountW'(b_done[bank]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (take[bank]) begin
        buffer_line_q[bank][buffer_tail_q[bank]]   <= wr_line[bank];
        buffer_data_q[bank][buffer_tail_q[bank]]   <= wr_data[bank];
        buffer_poison_q[bank][buffer_tail_q[bank]] <= wr_poison[bank];
        track_line_q[bank][track_tail_q[bank]]     <= wr_line[bank];
      end
    end
  end

  assign write_line_valid = track_valid_q;
  assign write_line = track_line_q;

  // AW ARBITRATION
  logic [  NUM_BANKS-1:0] aw_request;
  logic [  NUM_BANKS-1:0] aw_grant;
  logic [     BANK_W-1:0] aw_grant_bank;
  logic                   aw_grant_valid;
  logic                   aw_valid_q;
  logic [     BANK_W-1:0] aw_bank_q;
  logic [LINE_ADDR_W-1:0] aw_line_q;
  logic                   aw_free;
  logic                   aw_pick;  // buffer slot of the granted bank's next AW
  logic                   order_full;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      aw_request[bank] = buffer_count_q[bank] > sent_q[bank];
    end
  end

  bt_rr_arbiter #(
      .N(NUM_BANKS)
  ) u_aw_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (aw_request),
      .advance    (aw_free),
      .grant      (aw_grant),
      .grant_index(aw_grant_bank),
      .grant_valid(aw_grant_valid)
  );

  assign aw_free  = (!aw_valid_q || m_axi_awready) && !order_full;
  assign aw_issue = aw_free ? aw_grant : '0;
  assign aw_pick  = buffer_head_q[aw_grant_bank] ^ sent_q[aw_grant_bank][0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (aw_free) begin
      aw_valid_q <= aw_grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_free && aw_grant_valid) begin
      aw_bank_q <= aw_grant_bank;
      aw_line_q <= buffer_line_q[aw_grant_bank][aw_pick];
    end
  end

  assign m_axi_awvalid = aw_valid_q;
  assign m_axi_awid    = {aw_bank_q, RD_ENTRY_W'(0)};
  assign m_axi_awaddr  = {aw_line_q, OFFSET_W'(0)};
  assign m_axi_awlen   = 8'(AXI_BEATS_PER_LINE - 1);
  assign m_axi_awsize  = 3'($clog2(AXI_DATA_W / 8));
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;

  // W ORDER
  // Banks are queued in the order their AWs are accepted, and W beats follow that queue, so
  // no W beat leads its address.
  logic              order_valid;
  logic [BANK_W-1:0] order_bank;
  logic              order_pop;

  bt_flop_fifo #(
      .T    (logic [BANK_W-1:0]),
      .DEPTH(OrderDepth)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (aw_valid_q && m_axi_awready),
      .push_data (aw_bank_q),
      .full      (order_full),
      .pop       (order_pop),
      .head_valid(order_valid),
      .head      (order_bank)
  );

  // W REGISTER
  logic                  w_valid_q;
  logic                  w_beat_q;
  logic [AXI_DATA_W-1:0] w_data_q;
  logic                  w_last_q;
  logic                  w_poison_q;
  logic                  w_free;
  logic                  w_load;
  logic [    LINE_W-1:0] w_line;

  assign w_free = !w_valid_q || m_axi_wready;
  assign w_load = w_free && order_valid;
  assign order_pop = w_load && w_beat_q;
  assign w_line = buffer_data_q[order_bank][buffer_head_q[order_bank]];

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      release_line[bank] = order_pop && int'(order_bank) == bank;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      w_beat_q  <= 1'b0;
    end else if (w_free) begin
      w_valid_q <= order_valid;
      if (order_valid) begin
        w_beat_q <= !w_beat_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      w_data_q   <= w_beat_q ? w_line[AXI_DATA_W+:AXI_DATA_W] : w_line[AXI_DATA_W-1:0];
      w_last_q   <= w_beat_q;
      w_poison_q <= buffer_poison_q[order_bank][buffer_head_q[order_bank]];
    end
  end

  assign m_axi_wvalid = w_valid_q;
  assign m_axi_wdata  = w_data_q;
  assign m_axi_wstrb  = '1;
  assign m_axi_wlast  = w_last_q;
  assign m_axi_wuser  = w_poison_q;

  // B
  logic [NUM_BANKS-1:0] done_q;
  logic [NUM_BANKS-1:0] error_q;
  logic                 write_error_q;

  assign m_axi_bready = enable;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      b_done[bank] = m_axi_bvalid && m_axi_bready && int'(m_axi_bid[RD_ENTRY_W+:BANK_W]) == bank;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q        <= '0;
      error_q       <= '0;
      write_error_q <= 1'b0;
    end else begin
      done_q        <= b_done;
      error_q       <= m_axi_bresp != RespOkay ? b_done : '0;
      write_error_q <= (|b_done) && m_axi_bresp != RespOkay;
    end
  end

  assign wr_done     = done_q;
  assign wr_error    = error_q;
  assign write_error = write_error_q;

endmodule
