// Gate-level reset check: every control output of the bt_l2 netlist is known after reset.
`timescale 1ns / 1ps

module tb_gate_x;

  localparam int NumCores = 4;
  localparam int NumPairs = 8;
  localparam int ResetCycles = 32;
  localparam int ReadyLimit = 20000;
  localparam int HoldCycles = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.0415 clk = ~clk;

  // CONTROL OUTPUTS
  logic                l2_ready;
  logic                l2_restored;
  logic                irq;
  logic [NumCores-1:0] core_req_ready;
  logic [NumCores-1:0] core_rsp_valid;
  logic [NumCores-1:0] core_snp_valid;
  logic [NumCores-1:0] core_snprsp_ready;
  logic                m_axi_awvalid;
  logic                m_axi_wvalid;
  logic                m_axi_bready;
  logic                m_axi_arvalid;
  logic                m_axi_rready;
  logic                pready;
  logic                pslverr;
  logic                pwr_accept;
  logic                pwr_deny;
  logic [NumPairs-1:0] sram_pair_pwr_en;

  // Every valid input is held low and every ready input high, so the block sees an idle system.
  bt_l2_netlist u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .test_mode          (1'b0),
      .l2_ready           (l2_ready),
      .l2_restored        (l2_restored),
      .irq                (irq),
      .core_req_valid     ('0),
      .core_req_ready     (core_req_ready),
      .core_req_opcode    ('0),
      .core_req_id        ('0),
      .core_req_addr      ('0),
      .core_req_pc        ('0),
      .core_req_amo_op    ('0),
      .core_req_amo_size64('0),
      .core_req_poison    ('0),
      .core_req_data      ('0),
      .core_req_last      ('0),
      .core_rsp_valid     (core_rsp_valid),
      .core_rsp_ready     ('1),
      .core_rsp_opcode    (),
      .core_rsp_id        (),
      .core_rsp_grant     (),
      .core_rsp_data      (),
      .core_rsp_last      (),
      .core_rsp_poison    (),
      .core_rsp_error     (),
      .core_snp_valid     (core_snp_valid),
      .core_snp_ready     ('1),
      .core_snp_opcode    (),
      .core_snp_id        (),
      .core_snp_addr      (),
      .core_snprsp_valid  ('0),
      .core_snprsp_ready  (core_snprsp_ready),
      .core_snprsp_id     ('0),
      .core_snprsp_resp   ('0),
      .core_snprsp_poison ('0),
      .core_snprsp_data   ('0),
      .core_snprsp_last   ('0),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (1'b1),
      .m_axi_awid         (),
      .m_axi_awaddr       (),
      .m_axi_awlen        (),
      .m_axi_awsize       (),
      .m_axi_awburst      (),
      .m_axi_awcache      (),
      .m_axi_awprot       (),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (1'b1),
      .m_axi_wdata        (),
      .m_axi_wstrb        (),
      .m_axi_wlast        (),
      .m_axi_wuser        (),
      .m_axi_bvalid       (1'b0),
      .m_axi_bready       (m_axi_bready),
      .m_axi_bid          ('0),
      .m_axi_bresp        ('0),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (1'b1),
      .m_axi_arid         (),
      .m_axi_araddr       (),
      .m_axi_arlen        (),
      .m_axi_arsize       (),
      .m_axi_arburst      (),
      .m_axi_arcache      (),
      .m_axi_arprot       (),
      .m_axi_rvalid       (1'b0),
      .m_axi_rready       (m_axi_rready),
      .m_axi_rid          ('0),
      .m_axi_rdata        ('0),
      .m_axi_rresp        ('0),
      .m_axi_rlast        (1'b0),
      .psel               (1'b0),
      .penable            (1'b0),
      .pwrite             (1'b0),
      .paddr              ('0),
      .pwdata             ('0),
      .pstrb              ('0),
      .pprot              ('0),
      .prdata             (),
      .pready             (pready),
      .pslverr            (pslverr),
      .pwr_req            (1'b0),
      .pwr_accept         (pwr_accept),
      .pwr_deny           (pwr_deny),
      .sram_pair_pwr_en   (sram_pair_pwr_en)
  );

  // CHECK
  int checks = 0;
  int failures = 0;
  int cycle = 0;

  task automatic check_known(input string name, input logic [31:0] value, input int width);
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      checks++;
      if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
        failures++;
        if (failures <= 20) begin
          $display("FAIL cycle %0d after reset: %s[%0d] is %b", cycle, name, bit_index,
                   value[bit_index]);
        end
      end
    end
  endtask

  task automatic check_outputs();
    check_known("l2_ready", 32'(l2_ready), 1);
    check_known("l2_restored", 32'(l2_restored), 1);
    check_known("irq", 32'(irq), 1);
    check_known("core_req_ready", 32'(core_req_ready), NumCores);
    check_known("core_rsp_valid", 32'(core_rsp_valid), NumCores);
    check_known("core_snp_valid", 32'(core_snp_valid), NumCores);
    check_known("core_snprsp_ready", 32'(core_snprsp_ready), NumCores);
    check_known("m_axi_awvalid", 32'(m_axi_awvalid), 1);
    check_known("m_axi_wvalid", 32'(m_axi_wvalid), 1);
    check_known("m_axi_bready", 32'(m_axi_bready), 1);
    check_known("m_axi_arvalid", 32'(m_axi_arvalid), 1);
    check_known("m_axi_rready", 32'(m_axi_rready), 1);
    check_known("pready", 32'(pready), 1);
    check_known("pslverr", 32'(pslverr), 1);
    check_known("pwr_accept", 32'(pwr_accept), 1);
    check_known("pwr_deny", 32'(pwr_deny), 1);
    check_known("sram_pair_pwr_en", 32'(sram_pair_pwr_en), NumPairs);
  endtask

  // SEQUENCE
  // Outputs are sampled just before each rising edge, once the cell delays have settled.
  int ready_cycle = -1;

  initial begin
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    while (cycle < ReadyLimit && (ready_cycle < 0 || cycle < ready_cycle + HoldCycles)) begin
      @(negedge clk);
      check_outputs();
      if (ready_cycle < 0 && l2_ready === 1'b1) ready_cycle = cycle;
      @(posedge clk);
      cycle++;
    end

    if (ready_cycle < 0) begin
      failures++;
      $display("FAIL l2_ready did not rise within %0d cycles of reset", ReadyLimit);
    end else begin
      $display("l2_ready rose %0d cycles after reset", ready_cycle);
    end
    $display("%0d control output bits checked over %0d cycles, %0d unknown", checks, cycle,
             failures);
    if (failures == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
