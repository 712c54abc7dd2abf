// Buttress-L2 top level: core ports, four banks, AXI master and registers.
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

  localparam int SetW = $clog2(SETS_PER_BANK);

  if (SETS_PER_BANK < 16 || SETS_PER_BANK > 1024 || (1 << SetW) != SETS_PER_BANK)
  begin : g_sets_error
    $error("bt_l2: SETS_PER_BANK must be a power of two from 16 to 1024");
  end

  // UNIT INTERFACES
  bt_bank_port_if port_if[NUM_BANKS] ();
  bt_mem_if mem_if[NUM_BANKS] ();
  bt_place_if place_if[NUM_BANKS] ();
  bt_pwr_if #(
      .SET_W(SetW),
      .TAG_W(LINE_ADDR_W - BANK_W - SetW)
  ) pwr_if[NUM_BANKS] ();
  bt_maint_if #(.SET_W(SetW)) maint_if[NUM_BANKS] ();

  bank_cfg_t                    cfg;
  logic         [NUM_BANKS-1:0] bank_clk;
  logic         [NUM_BANKS-1:0] bank_clock_en;
  logic         [NUM_BANKS-1:0] bank_wake;
  logic         [NUM_BANKS-1:0] bank_req_valid;
  logic [NUM_BANKS-1:0][NUM_CORES-1:0] bank_req_credit;
  logic                         pwr_busy;
  logic                         restore_error;
  logic [NUM_BANKS*SRAM_PAIRS-1:0] pair_status;
  place_cfg_t                   place_cfg;
  pwr_cfg_t                     pwr_cfg;
  logic                         prefetch_en;
  logic         [NUM_CORES-1:0] prefetch_issued;
  logic         [NUM_CORES-1:0] prefetch_dropped;
  maint_cmd_t                   maint_cmd;
  bank_events_t [NUM_BANKS-1:0] bank_events;
  err_report_t  [NUM_BANKS-1:0] bank_err_report;
  logic         [NUM_BANKS-1:0][1:0] bank_err_lost;
  logic         [NUM_BANKS-1:0] bank_scrub_wake;
  logic         [NUM_BANKS-1:0] bank_ready;
  logic                         axi_write_error;

  // INGRESS
  bt_ingress u_ingress (
      .clk                (clk),
      .rst_n              (rst_n),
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
      .prefetch_en        (prefetch_en),
      .prefetch_issued    (prefetch_issued),
      .prefetch_dropped   (prefetch_dropped),
      .port_if            (port_if)
  );

  // BANKS
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    bt_clock_gate u_clock_gate (
        .clk_i        (clk),
        .enable_i     (bank_clock_en[bank]),
        .test_enable_i(test_mode),
        .clk_o        (bank_clk[bank])
    );

    bt_bank #(
        .SETS(SETS_PER_BANK)
    ) u_bank (
        .clk     (bank_clk[bank]),
        .clk_free(clk),
        .rst_n   (rst_n),
        .bank_id (BANK_W'(bank)),
        .port_if (port_if[bank]),
        .mem_if  (mem_if[bank]),
        .place_if(place_if[bank]),
        .pwr_if  (pwr_if[bank]),
        .maint_if(maint_if[bank]),
        .cfg       (cfg),
        .events    (bank_events[bank]),
        .err_report(bank_err_report[bank]),
        .err_lost  (bank_err_lost[bank]),
        .scrub_wake(bank_scrub_wake[bank])
    );

    assign bank_ready[bank]               = port_if[bank].bank_ready;
    assign bank_req_valid[bank]           = port_if[bank].req_valid;
    assign bank_req_credit[bank]          = port_if[bank].req_credit;
    assign bank_wake[bank]                = port_if[bank].wake || port_if[bank].req_valid ||
                                            port_if[bank].srsp_valid ||
                                            place_if[bank].update_valid ||
                                            maint_if[bank].op_valid || bank_scrub_wake[bank];
  end

  // MAINTENANCE
  logic maint_busy;
  logic maint_done;
  logic maint_hold;

  bt_maint #(
      .SETS_PER_BANK(SETS_PER_BANK)
  ) u_maint (
      .clk     (clk),
      .rst_n   (rst_n),
      .cmd     (maint_cmd),
      .maint_if(maint_if),
      .busy    (maint_busy),
      .done    (maint_done)
  );

  // A start counts as busy in its own cycle, so that a power-down judged in that cycle is denied.
  assign maint_hold = maint_busy || maint_cmd.start;

  // PREDICTOR
  logic [2:0][31:0] pred_data;

  bt_place u_place (
      .clk      (clk),
      .rst_n    (rst_n),
      .place_if (place_if),
      .cfg      (place_cfg),
      .pred_data(pred_data)
  );

  // Gated with the reset itself so that no port is ready in the first cycle of a reset, before
  // the first edge has cleared the bank flops.
  assign l2_ready = rst_n && (&bank_ready);

  // AXI MASTER
  bt_axi u_axi (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (l2_ready),
      .mem_if       (mem_if),
      .write_error  (axi_write_error),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wuser  (m_axi_wuser),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

  // REGISTERS
  bt_regs #(
      .SETS_PER_BANK(SETS_PER_BANK)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .l2_ready       (l2_ready),
      .l2_restored    (l2_restored),
      .maint_busy     (maint_busy),
      .maint_done     (maint_done),
      .pwr_busy       (pwr_busy),
      .restore_error  (restore_error),
      .pair_status    (pair_status),
      .axi_write_error(axi_write_error),
      .bank_events    (bank_events),
      .prefetch_issued(prefetch_issued),
      .prefetch_dropped(prefetch_dropped),
      .err_report     (bank_err_report),
      .err_lost       (bank_err_lost),
      .pred_data      (pred_data),
      .cfg            (cfg),
      .place_cfg      (place_cfg),
      .pwr_cfg        (pwr_cfg),
      .prefetch_en    (prefetch_en),
      .maint_cmd      (maint_cmd),
      .irq            (irq)
  );

  // POWER
  bt_pwr #(
      .SETS_PER_BANK(SETS_PER_BANK)
  ) u_pwr (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (pwr_cfg),
      .retry_limit     (cfg.retry_limit),
      .maint_busy      (maint_hold),
      .pwr_busy        (pwr_busy),
      .restore_error   (restore_error),
      .l2_restored     (l2_restored),
      .pair_status     (pair_status),
      .pwr_req         (pwr_req),
      .pwr_accept      (pwr_accept),
      .pwr_deny        (pwr_deny),
      .sram_pair_pwr_en(sram_pair_pwr_en),
      .core_req_valid  (core_req_valid),
      .bank_req_valid  (bank_req_valid),
      .bank_req_credit (bank_req_credit),
      .bank_wake       (bank_wake),
      .bank_clock_en   (bank_clock_en),
      .pwr_if          (pwr_if)
  );

endmodule
