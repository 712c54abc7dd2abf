// AXI read side: bank arbitration onto AR, and line assembly from R beats into bank fills.
module bt_axi_read
  import bt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable, // out of reset and initialized

    // BANK READS
    input  logic [ NUM_BANKS-1:0]                  rd_valid,
    output logic [ NUM_BANKS-1:0]                  rd_ready,
    input  logic [ NUM_BANKS-1:0][LINE_ADDR_W-1:0] rd_line,
    input  logic [ NUM_BANKS-1:0][ RD_ENTRY_W-1:0] rd_entry,
    output logic [ NUM_BANKS-1:0]                  fill_valid,
    output logic [RD_ENTRY_W-1:0]                  fill_entry,
    output logic [    LINE_W-1:0]                  fill_data,
    output logic                                   fill_error,

    // LINES WITH A WRITE IN FLIGHT
    input logic [NUM_BANKS-1:0][AWR_ENTRIES-1:0]                  write_line_valid,
    input logic [NUM_BANKS-1:0][AWR_ENTRIES-1:0][LINE_ADDR_W-1:0] write_line,

    // AR AND R
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [    ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam int BeatStoreDepth = 1 << AXI_ID_W;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [AXI_ID_W-1:0]    id;
  } ar_entry_t;

  // BANK ARBITRATION
  logic      [NUM_BANKS-1:0] grant;
  logic      [   BANK_W-1:0] grant_bank;
  logic                      grant_valid;
  logic                      queue_full;
  logic                      queue_valid;
  ar_entry_t                 queue_head;
  ar_entry_t                 queue_push;
  logic                      queue_pop;
  logic                      ar_hold;

  bt_rr_arbiter #(
      .N(NUM_BANKS)
  ) u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (rd_valid),
      .advance    (!queue_full),
      .grant      (grant),
      .grant_index(grant_bank),
      .grant_valid(grant_valid)
  );

  assign rd_ready = queue_full ? '0 : grant;
  assign queue_push.line = rd_line[grant_bank];
  assign queue_push.id = {grant_bank, rd_entry[grant_bank]};

  bt_flop_fifo #(
      .T    (ar_entry_t),
      .DEPTH(2)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (grant_valid && !queue_full),
      .push_data (queue_push),
      .full      (queue_full),
      .pop       (queue_pop),
      .head_valid(queue_valid),
      .head      (queue_head)
  );

  // WRITE HOLD
  // A read of a line whose write is buffered or awaits its response waits here. The banks
  // order such reads themselves, so this only guards memory ordering.
  always_comb begin
    ar_hold = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int entry = 0; entry < AWR_ENTRIES; entry++) begin
        ar_hold = ar_hold || (write_line_valid[bank][entry] &&
                              write_line[bank][entry] == queue_head.line);
      end
    end
    ar_hold = ar_hold && queue_valid;
  end

  // AR REGISTER
  logic      ar_valid_q;
  ar_entry_t ar_q;
  logic      ar_free;

  assign ar_free   = !ar_valid_q || m_axi_arready;
  assign queue_pop = ar_free && queue_valid && !ar_hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_free) begin
      ar_valid_q <= queue_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      ar_q <= queue_head;
    end
  end

  // The reset gates the valid directly, so AR is quiet from the first cycle of a reset.
  assign m_axi_arvalid = rst_n && ar_valid_q;
  assign m_axi_arid    = ar_q.id;
  assign m_axi_araddr  = {ar_q.line, OFFSET_W'(0)};
  assign m_axi_arlen   = 8'(AXI_BEATS_PER_LINE - 1);
  assign m_axi_arsize  = 3'($clog2(AXI_DATA_W / 8));
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;

  // R BEATS
  // The first beat of each read waits in a store indexed by RID, because reads of
  // different IDs may interleave their beats.
  logic                  r_accept;
  logic                  first_store;
  logic                  last_seen_q;
  logic [  AXI_ID_W-1:0] last_id_q;
  logic [AXI_DATA_W-1:0] last_data_q;
  logic                  last_error_q;
  logic [  AXI_DATA_W:0] first_beat;  // {error, data}

  assign m_axi_rready = enable;
  assign r_accept = m_axi_rvalid && m_axi_rready;
  assign first_store = r_accept && !m_axi_rlast;

  // A beat that is not the last writes the store and the last beat reads it, so one
  // single-port RAM serves both.
  bt_ram_sp #(
      .DEPTH(BeatStoreDepth),
      .WIDTH(AXI_DATA_W + 1)
  ) u_first_beats (
      .clk    (clk),
      .en_i   (r_accept),
      .we_i   (first_store),
      .addr_i (m_axi_rid),
      .wdata_i({m_axi_rresp != RespOkay, m_axi_rdata}),
      .rdata_o(first_beat)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_seen_q <= 1'b0;
    end else begin
      last_seen_q <= r_accept && m_axi_rlast;
    end
  end

  always_ff @(posedge clk) begin
    if (r_accept && m_axi_rlast) begin
      last_id_q    <= m_axi_rid;
      last_data_q  <= m_axi_rdata;
      last_error_q <= m_axi_rresp != RespOkay;
    end
  end

  // FILL
  // The store answers in the cycle after the last beat, so the fill leaves straight from its
  // output and the last-beat register.
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      fill_valid[bank] = last_seen_q && int'(last_id_q[RD_ENTRY_W+:BANK_W]) == bank;
    end
  end

  assign fill_entry = last_id_q[RD_ENTRY_W-1:0];
  assign fill_data  = {last_data_q, first_beat[AXI_DATA_W-1:0]};
  assign fill_error = last_error_q || first_beat[AXI_DATA_W];

endmodule
