// Gate-level stand-in for bt_l2: the synthesized netlist behind the ports of the RTL top.
module bt_l2
  import bt_pkg::*;
#(
    parameter int SETS_PER_BANK = DEFAULT_SETS_PER_BANK
) (
    // CLOCK, RESET AND STATUS
    input  logic clk,
    input  logic rst_n,
    input  logic test_mode,
    output logic l2_ready,
    output logic l2_restored,
    output logic irq,

    // CORE REQUESTS
    input  logic [NUM_CORES-1:0]                      core_req_valid,
    output logic [NUM_CORES-1:0]                      core_req_ready,
    input  logic [NUM_CORES-1:0][$bits(req_op_e)-1:0] core_req_opcode,
    input  logic [NUM_CORES-1:0][       REQ_ID_W-1:0] core_req_id,
    input  logic [NUM_CORES-1:0][         ADDR_W-1:0] core_req_addr,
    input  logic [NUM_CORES-1:0][           PC_W-1:0] core_req_pc,
    input  logic [NUM_CORES-1:0][$bits(amo_op_e)-1:0] core_req_amo_op,
    input  logic [NUM_CORES-1:0]                      core_req_amo_size64,
    input  logic [NUM_CORES-1:0]                      core_req_poison,
    input  logic [NUM_CORES-1:0][         BEAT_W-1:0] core_req_data,
    input  logic [NUM_CORES-1:0]                      core_req_last,

    // CORE RESPONSES
    output logic [NUM_CORES-1:0]                      core_rsp_valid,
    input  logic [NUM_CORES-1:0]                      core_rsp_ready,
    output logic [NUM_CORES-1:0][$bits(rsp_op_e)-1:0] core_rsp_opcode,
    output logic [NUM_CORES-1:0][       REQ_ID_W-1:0] core_rsp_id,
    output logic [NUM_CORES-1:0][ $bits(grant_e)-1:0] core_rsp_grant,
    output logic [NUM_CORES-1:0][         BEAT_W-1:0] core_rsp_data,
    output logic [NUM_CORES-1:0]                      core_rsp_last,
    output logic [NUM_CORES-1:0]                      core_rsp_poison,
    output logic [NUM_CORES-1:0]                      core_rsp_error,

    // CORE SNOOPS
    output logic [NUM_CORES-1:0]                      core_snp_valid,
    input  logic [NUM_CORES-1:0]                      core_snp_ready,
    output logic [NUM_CORES-1:0][$bits(snp_op_e)-1:0] core_snp_opcode,
    output logic [NUM_CORES-1:0][       SNP_ID_W-1:0] core_snp_id,
    output logic [NUM_CORES-1:0][         ADDR_W-1:0] core_snp_addr,

    // CORE SNOOP RESPONSES
    input  logic [NUM_CORES-1:0]                       core_snprsp_valid,
    output logic [NUM_CORES-1:0]                       core_snprsp_ready,
    input  logic [NUM_CORES-1:0][        SNP_ID_W-1:0] core_snprsp_id,
    input  logic [NUM_CORES-1:0][$bits(snp_rsp_e)-1:0] core_snprsp_resp,
    input  logic [NUM_CORES-1:0]                       core_snprsp_poison,
    input  logic [NUM_CORES-1:0][          BEAT_W-1:0] core_snprsp_data,
    input  logic [NUM_CORES-1:0]                       core_snprsp_last,

    // AXI4 MASTER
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
    input  logic                    m_axi_rlast,

    // APB4 SLAVE
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    // POWER
    input  logic                            pwr_req,
    output logic                            pwr_accept,
    output logic                            pwr_deny,
    output logic [NUM_BANKS*SRAM_PAIRS-1:0] sram_pair_pwr_en
);

  // SIZE
  // The netlist is synthesized for one size, which the testbench must use.
  if (SETS_PER_BANK != `BT_GATE_SETS_PER_BANK) begin : g_size
    $fatal(
        1,
        "bt_l2 netlist has %0d sets per bank, the testbench asks for %0d",
        `BT_GATE_SETS_PER_BANK,
        SETS_PER_BANK
    );
  end

  // NETLIST
  bt_l2_netlist u_netlist (
      .clk                (clk),
      .rst_n              (rst_n),
      .test_mode          (test_mode),
      .l2_ready           (l2_ready),
      .l2_restored        (l2_restored),
      .irq                (irq),
      .core_req_valid     (core_req_valid),
      .core_req_ready     (core_req_ready),
      .core_req_opcode    (core_req_opcode),
      .core_req_id        (core_req_id),
      .core_req_addr      (core_req_addr),
      .core_req_pc        (core_req_pc),
      .core_req_amo_op    (core_req_amo_op),
      .core_req_amo_size64(core_req_amo_size64),
      .core_req_poison    (core_req_poison),
      .core_req_data      (core_req_data),
      .core_req_last      (core_req_last),
      .core_rsp_valid     (core_rsp_valid),
      .core_rsp_ready     (core_rsp_ready),
      .core_rsp_opcode    (core_rsp_opcode),
      .core_rsp_id        (core_rsp_id),
      .core_rsp_grant     (core_rsp_grant),
      .core_rsp_data      (core_rsp_data),
      .core_rsp_last      (core_rsp_last),
      .core_rsp_poison    (core_rsp_poison),
      .core_rsp_error     (core_rsp_error),
      .core_snp_valid     (core_snp_valid),
      .core_snp_ready     (core_snp_ready),
      .core_snp_opcode    (core_snp_opcode),
      .core_snp_id        (core_snp_id),
      .core_snp_addr      (core_snp_addr),
      .core_snprsp_valid  (core_snprsp_valid),
      .core_snprsp_ready  (core_snprsp_ready),
      .core_snprsp_id     (core_snprsp_id),
      .core_snprsp_resp   (core_snprsp_resp),
      .core_snprsp_poison (core_snprsp_poison),
      .core_snprsp_data   (core_snprsp_data),
      .core_snprsp_last   (core_snprsp_last),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awcache      (m_axi_awcache),
      .m_axi_awprot       (m_axi_awprot),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_wuser        (m_axi_wuser),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_arcache      (m_axi_arcache),
      .m_axi_arprot       (m_axi_arprot),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .paddr              (paddr),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .pprot              (pprot),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .pwr_req            (pwr_req),
      .pwr_accept         (pwr_accept),
      .pwr_deny           (pwr_deny),
      .sram_pair_pwr_en   (sram_pair_pwr_en)
  );

  // BANK MONITORS
  // The testbench reads each bank's gated clock and event outputs, and the predictor events, by
  // their RTL paths. Here they are taken from the ports of the bank instances, which the netlist
  // keeps as one module (syn/share_bank.tcl).
  logic         [NUM_BANKS-1:0] bank_clk;
  bank_events_t                 bank_events[NUM_BANKS];

  bt_place_if place_if[NUM_BANKS] ();

  assign bank_clk[0] = u_netlist.\g_bank[0].u_bank .clk;
  assign bank_clk[1] = u_netlist.\g_bank[1].u_bank .clk;
  assign bank_clk[2] = u_netlist.\g_bank[2].u_bank .clk;
  assign bank_clk[3] = u_netlist.\g_bank[3].u_bank .clk;

  assign bank_events[0] = u_netlist.\g_bank[0].u_bank .events;
  assign bank_events[1] = u_netlist.\g_bank[1].u_bank .events;
  assign bank_events[2] = u_netlist.\g_bank[2].u_bank .events;
  assign bank_events[3] = u_netlist.\g_bank[3].u_bank .events;

  assign place_if[0].event_valid = u_netlist.\g_bank[0].u_bank .\place_if.event_valid ;
  assign place_if[1].event_valid = u_netlist.\g_bank[1].u_bank .\place_if.event_valid ;
  assign place_if[2].event_valid = u_netlist.\g_bank[2].u_bank .\place_if.event_valid ;
  assign place_if[3].event_valid = u_netlist.\g_bank[3].u_bank .\place_if.event_valid ;

  assign place_if[0].event_ready = u_netlist.\g_bank[0].u_bank .\place_if.event_ready ;
  assign place_if[1].event_ready = u_netlist.\g_bank[1].u_bank .\place_if.event_ready ;
  assign place_if[2].event_ready = u_netlist.\g_bank[2].u_bank .\place_if.event_ready ;
  assign place_if[3].event_ready = u_netlist.\g_bank[3].u_bank .\place_if.event_ready ;

  assign place_if[0].event_data = u_netlist.\g_bank[0].u_bank .\place_if.event_data ;
  assign place_if[1].event_data = u_netlist.\g_bank[1].u_bank .\place_if.event_data ;
  assign place_if[2].event_data = u_netlist.\g_bank[2].u_bank .\place_if.event_data ;
  assign place_if[3].event_data = u_netlist.\g_bank[3].u_bank .\place_if.event_data ;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    bt_gate_bank u_bank (
        .clk   (bank_clk[bank]),
        .events(bank_events[bank])
    );
  end

endmodule
