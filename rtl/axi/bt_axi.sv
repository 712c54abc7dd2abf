// AXI4 master shared by the four banks.
module bt_axi
  import bt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable, // out of reset and initialized

    // BANKS
    bt_mem_if.axi mem_if[NUM_BANKS],
    output logic write_error,

    // AXI4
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
    input  logic [    AXI_ID_W-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,
    output logic                    m_axi_arvalid,
    input  logic                    m_axi_arready,
    output logic [    AXI_ID_W-1:0] m_axi_arid,
    output logic [      ADDR_W-1:0] m_axi_araddr,
    output logic [             7:0] m_axi_arlen,
    output logic [             2:0] m_axi_arsize,
    output logic [             1:0] m_axi_arburst,
    output logic [             3:0] m_axi_arcache,
    output logic [             2:0] m_axi_arprot,
    input  logic                    m_axi_rvalid,
    output logic                    m_axi_rready,
    input  logic [    AXI_ID_W-1:0] m_axi_rid,
    input  logic [  AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [             1:0] m_axi_rresp,
    input  logic                    m_axi_rlast
);

  // BANK SIGNALS
  logic [ NUM_BANKS-1:0]                  rd_valid;
  logic [ NUM_BANKS-1:0]                  rd_ready;
  logic [ NUM_BANKS-1:0][LINE_ADDR_W-1:0] rd_line;
  logic [ NUM_BANKS-1:0][ RD_ENTRY_W-1:0] rd_entry;
  logic [ NUM_BANKS-1:0]                  fill_valid;
  logic [RD_ENTRY_W-1:0]                  fill_entry;
  logic [    LINE_W-1:0]                  fill_data;
  logic                                   fill_error;
  logic [ NUM_BANKS-1:0]                  wr_valid;
  logic [ NUM_BANKS-1:0]                  wr_ready;
  logic [ NUM_BANKS-1:0][LINE_ADDR_W-1:0] wr_line;
  logic [ NUM_BANKS-1:0][     LINE_W-1:0] wr_data;
  logic [ NUM_BANKS-1:0]                  wr_poison;
  logic [ NUM_BANKS-1:0]                  wr_done;
  logic [ NUM_BANKS-1:0]                  wr_error;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign rd_valid[bank]          = mem_if[bank].rd_valid;
    assign rd_line[bank]           = mem_if[bank].rd_line;
    assign rd_entry[bank]          = mem_if[bank].rd_entry;
    assign mem_if[bank].rd_ready   = rd_ready[bank];

    assign mem_if[bank].fill_valid = fill_valid[bank];
    assign mem_if[bank].fill_entry = fill_entry;
    assign mem_if[bank].fill_data  = fill_data;
    assign mem_if[bank].fill_error = fill_error;

    assign wr_valid[bank]          = mem_if[bank].wr_valid;
    assign wr_line[bank]           = mem_if[bank].wr_line;
    assign wr_data[bank]           = mem_if[bank].wr_data;
    assign wr_poison[bank]         = mem_if[bank].wr_poison;
    assign mem_if[bank].wr_ready   = wr_ready[bank];
    assign mem_if[bank].wr_done    = wr_done[bank];
    assign mem_if[bank].wr_error   = wr_error[bank];
  end

  // WRITES
  logic [NUM_BANKS-1:0][AWR_ENTRIES-1:0]                  write_line_valid;
  logic [NUM_BANKS-1:0][AWR_ENTRIES-1:0][LINE_ADDR_W-1:0] write_line;

  bt_axi_write u_write (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (enable),
      .wr_valid        (wr_valid),
      .wr_ready        (wr_ready),
      .wr_line         (wr_line),
      .wr_data         (wr_data),
      .wr_poison       (wr_poison),
      .wr_done         (wr_done),
      .wr_error        (wr_error),
      .write_error     (write_error),
      .write_line_valid(write_line_valid),
      .write_line      (write_line),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wuser     (m_axi_wuser),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp)
  );

  // READS
  bt_axi_read u_read (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (enable),
      .rd_valid        (rd_valid),
      .rd_ready        (rd_ready),
      .rd_line         (rd_line),
      .rd_entry        (rd_entry),
      .fill_valid      (fill_valid),
      .fill_entry      (fill_entry),
      .fill_data       (fill_data),
      .fill_error      (fill_error),
      .write_line_valid(write_line_valid),
      .write_line      (write_line),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast)
  );

endmodule
