`ifndef BT_TB_SETS_PER_BANK
`define BT_TB_SETS_PER_BANK 1024
`endif

// Every task and function is kept out of line, and Verilator reports each one that uses a
// module variable as IMPURE. They run only from initial and clocked processes, so the warning
// is waived here.
// verilator lint_off IMPURE
module tb_top;

  import bt_pkg::*;
  import bt_ref_pkg::*;

  parameter int SETS_PER_BANK = `BT_TB_SETS_PER_BANK;

  // CLOCK AND RESET
  logic clk = 0;
  logic rst_n = 0;
  logic test_mode = 0;

  always #1 clk = ~clk;

  // DUT PORTS
  logic                                          l2_ready;
  logic                                          l2_restored;
  logic                                          irq;

  logic [           NUM_CORES-1:0]               core_req_valid;
  logic [           NUM_CORES-1:0]               core_req_ready;
  logic [           NUM_CORES-1:0][         3:0] core_req_opcode;
  logic [           NUM_CORES-1:0][REQ_ID_W-1:0] core_req_id;
  logic [           NUM_CORES-1:0][  ADDR_W-1:0] core_req_addr;
  logic [           NUM_CORES-1:0][    PC_W-1:0] core_req_pc;
  logic [           NUM_CORES-1:0][         3:0] core_req_amo_op;
  logic [           NUM_CORES-1:0]               core_req_amo_size64;
  logic [           NUM_CORES-1:0]               core_req_poison;
  logic [           NUM_CORES-1:0][  BEAT_W-1:0] core_req_data;
  logic [           NUM_CORES-1:0]               core_req_last;

  logic [           NUM_CORES-1:0]               core_rsp_valid;
  logic [           NUM_CORES-1:0]               core_rsp_ready;
  logic [           NUM_CORES-1:0][         1:0] core_rsp_opcode;
  logic [           NUM_CORES-1:0][REQ_ID_W-1:0] core_rsp_id;
  logic [           NUM_CORES-1:0][         1:0] core_rsp_grant;
  logic [           NUM_CORES-1:0][  BEAT_W-1:0] core_rsp_data;
  logic [           NUM_CORES-1:0]               core_rsp_last;
  logic [           NUM_CORES-1:0]               core_rsp_poison;
  logic [           NUM_CORES-1:0]               core_rsp_error;

  logic [           NUM_CORES-1:0]               core_snp_valid;
  logic [           NUM_CORES-1:0]               core_snp_ready;
  logic [           NUM_CORES-1:0][         1:0] core_snp_opcode;
  logic [           NUM_CORES-1:0][SNP_ID_W-1:0] core_snp_id;
  logic [           NUM_CORES-1:0][  ADDR_W-1:0] core_snp_addr;

  logic [           NUM_CORES-1:0]               core_snprsp_valid;
  logic [           NUM_CORES-1:0]               core_snprsp_ready;
  logic [           NUM_CORES-1:0][SNP_ID_W-1:0] core_snprsp_id;
  logic [           NUM_CORES-1:0][         1:0] core_snprsp_resp;
  logic [           NUM_CORES-1:0]               core_snprsp_poison;
  logic [           NUM_CORES-1:0][  BEAT_W-1:0] core_snprsp_data;
  logic [           NUM_CORES-1:0]               core_snprsp_last;

  logic                                          m_axi_awvalid;
  logic                                          m_axi_awready;
  logic [            AXI_ID_W-1:0]               m_axi_awid;
  logic [              ADDR_W-1:0]               m_axi_awaddr;
  logic [                     7:0]               m_axi_awlen;
  logic [                     2:0]               m_axi_awsize;
  logic [                     1:0]               m_axi_awburst;
  logic [                     3:0]               m_axi_awcache;
  logic [                     2:0]               m_axi_awprot;
  logic                                          m_axi_wvalid;
  logic                                          m_axi_wready;
  logic [          AXI_DATA_W-1:0]               m_axi_wdata;
  logic [                    31:0]               m_axi_wstrb;
  logic                                          m_axi_wlast;
  logic [                     0:0]               m_axi_wuser;
  logic                                          m_axi_bvalid;
  logic                                          m_axi_bready;
  logic [            AXI_ID_W-1:0]               m_axi_bid;
  logic [                     1:0]               m_axi_bresp;
  logic                                          m_axi_arvalid;
  logic                                          m_axi_arready;
  logic [            AXI_ID_W-1:0]               m_axi_arid;
  logic [              ADDR_W-1:0]               m_axi_araddr;
  logic [                     7:0]               m_axi_arlen;
  logic [                     2:0]               m_axi_arsize;
  logic [                     1:0]               m_axi_arburst;
  logic [                     3:0]               m_axi_arcache;
  logic [                     2:0]               m_axi_arprot;
  logic                                          m_axi_rvalid;
  logic                                          m_axi_rready;
  logic [            AXI_ID_W-1:0]               m_axi_rid;
  logic [          AXI_DATA_W-1:0]               m_axi_rdata;
  logic [                     1:0]               m_axi_rresp;
  logic                                          m_axi_rlast;

  logic                                          psel;
  logic                                          penable;
  logic                                          pwrite;
  logic [                    11:0]               paddr;
  logic [                    31:0]               pwdata;
  logic [                     3:0]               pstrb;
  logic [                     2:0]               pprot;
  logic [                    31:0]               prdata;
  logic                                          pready;
  logic                                          pslverr;

  logic                                          pwr_req;
  logic                                          pwr_accept;
  logic                                          pwr_deny;
  logic [NUM_BANKS*SRAM_PAIRS-1:0]               sram_pair_pwr_en;

  // DESIGN
  bt_l2 #(
      .SETS_PER_BANK(SETS_PER_BANK)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .test_mode(test_mode),
      .l2_ready(l2_ready),
      .l2_restored(l2_restored),
      .irq(irq),
      .core_req_valid(core_req_valid),
      .core_req_ready(core_req_ready),
      .core_req_opcode(core_req_opcode),
      .core_req_id(core_req_id),
      .core_req_addr(core_req_addr),
      .core_req_pc(core_req_pc),
      .core_req_amo_op(core_req_amo_op),
      .core_req_amo_size64(core_req_amo_size64),
      .core_req_poison(core_req_poison),
      .core_req_data(core_req_data),
      .core_req_last(core_req_last),
      .core_rsp_valid(core_rsp_valid),
      .core_rsp_ready(core_rsp_ready),
      .core_rsp_opcode(core_rsp_opcode),
      .core_rsp_id(core_rsp_id),
      .core_rsp_grant(core_rsp_grant),
      .core_rsp_data(core_rsp_data),
      .core_rsp_last(core_rsp_last),
      .core_rsp_poison(core_rsp_poison),
      .core_rsp_error(core_rsp_error),
      .core_snp_valid(core_snp_valid),
      .core_snp_ready(core_snp_ready),
      .core_snp_opcode(core_snp_opcode),
      .core_snp_id(core_snp_id),
      .core_snp_addr(core_snp_addr),
      .core_snprsp_valid(core_snprsp_valid),
      .core_snprsp_ready(core_snprsp_ready),
      .core_snprsp_id(core_snprsp_id),
      .core_snprsp_resp(core_snprsp_resp),
      .core_snprsp_poison(core_snprsp_poison),
      .core_snprsp_data(core_snprsp_data),
      .core_snprsp_last(core_snprsp_last),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wuser(m_axi_wuser),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .pwr_req(pwr_req),
      .pwr_accept(pwr_accept),
      .pwr_deny(pwr_deny),
      .sram_pair_pwr_en(sram_pair_pwr_en)
  );

  // CORES
  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core
    bt_l1_bfm #(
        .CORE(c)
    ) u_l1 (
        .clk(clk),
        .rst_n(rst_n),
        .l2_ready(l2_ready),
        .req_valid(core_req_valid[c]),
        .req_ready(core_req_ready[c]),
        .req_opcode(core_req_opcode[c]),
        .req_id(core_req_id[c]),
        .req_addr(core_req_addr[c]),
        .req_pc(core_req_pc[c]),
        .req_amo_op(core_req_amo_op[c]),
        .req_amo_size64(core_req_amo_size64[c]),
        .req_poison(core_req_poison[c]),
        .req_data(core_req_data[c]),
        .req_last(core_req_last[c]),
        .rsp_valid(core_rsp_valid[c]),
        .rsp_ready(core_rsp_ready[c]),
        .rsp_opcode(core_rsp_opcode[c]),
        .rsp_id(core_rsp_id[c]),
        .rsp_grant(core_rsp_grant[c]),
        .rsp_data(core_rsp_data[c]),
        .rsp_last(core_rsp_last[c]),
        .rsp_poison(core_rsp_poison[c]),
        .rsp_error(core_rsp_error[c]),
        .snp_valid(core_snp_valid[c]),
        .snp_ready(core_snp_ready[c]),
        .snp_opcode(core_snp_opcode[c]),
        .snp_id(core_snp_id[c]),
        .snp_addr(core_snp_addr[c]),
        .snprsp_valid(core_snprsp_valid[c]),
        .snprsp_ready(core_snprsp_ready[c]),
        .snprsp_id(core_snprsp_id[c]),
        .snprsp_resp(core_snprsp_resp[c]),
        .snprsp_poison(core_snprsp_poison[c]),
        .snprsp_data(core_snprsp_data[c]),
        .snprsp_last(core_snprsp_last[c])
    );
  end

  // MEMORY, APB AND POWER
  bt_axi_mem_bfm u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .l2_ready(l2_ready),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot(m_axi_awprot),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .wuser(m_axi_wuser),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arsize(m_axi_arsize),
      .arburst(m_axi_arburst),
      .arcache(m_axi_arcache),
      .arprot(m_axi_arprot),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast)
  );

  bt_apb_bfm u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  bt_pwr_bfm u_pwr (
      .clk(clk),
      .rst_n(rst_n),
      .pwr_req(pwr_req),
      .pwr_accept(pwr_accept),
      .pwr_deny(pwr_deny)
  );

  // WATCHDOG
  longint cycle = 0;
  longint max_cycles;

  initial if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 400_000;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        $display("core %0d: %0d commands queued, %0d requests outstanding", c, cmd_q[c].size(),
                 outstanding[c]);
      end
      $fatal(1, "%s: watchdog, no end of test after %0d cycles", test_name, max_cycles);
    end
  end

  // RESET AND INITIALIZATION
  // The readies and l2_ready are checked against rst_n itself, so the first cycle of a reset is
  // covered. Valid outputs may still be high in that cycle and must be low from the edge that
  // samples rst_n low until l2_ready.
  bit reset_seen = 0;
  bit initializing = 0;
  longint reset_release_cycle;
  longint ready_cycle;
  int first_reset_cycles = 0;
  int first_cycle_requests = 0;  // first reset cycles with a core request presented
  int first_cycle_snoop_responses = 0;

  function automatic string readies_high();
    /*verilator no_inline_task*/
    string names;
    names = "";
    if (core_req_ready != 0) names = {names, $sformatf(" core_req_ready=%b", core_req_ready)};
    if (core_snprsp_ready != 0) begin
      names = {names, $sformatf(" core_snprsp_ready=%b", core_snprsp_ready)};
    end
    if (pready) names = {names, " pready"};
    if (m_axi_rready) names = {names, " m_axi_rready"};
    if (m_axi_bready) names = {names, " m_axi_bready"};
    if (!rst_n && l2_ready) names = {names, " l2_ready"};
    return names;
  endfunction

  always @(posedge clk) begin
    string readies, when;
    readies = readies_high();
    when = "during reset or initialization";
    if (!rst_n && !reset_seen) begin
      when = "in the first cycle of reset";
      first_reset_cycles++;
      if (core_req_valid != 0) first_cycle_requests++;
      if (core_snprsp_valid != 0) first_cycle_snoop_responses++;
    end
    if ((!rst_n || reset_seen || (initializing && !l2_ready)) && readies != "") begin
      soft_check(0, $sformatf("ready high %s:%s (core_req_valid %b)", when, readies, core_req_valid
                 ));
    end
    if (reset_seen || (initializing && !l2_ready)) begin
      if (core_rsp_valid != 0 || core_snp_valid != 0 || m_axi_arvalid || m_axi_awvalid ||
          m_axi_wvalid) begin
        soft_check(0, "valid output high during reset or initialization");
      end
    end
    if (!rst_n) begin
      reset_seen   <= 1;
      initializing <= 1;
    end else begin
      reset_seen <= 0;
      if (reset_seen) reset_release_cycle <= cycle;
      if (initializing && l2_ready) begin
        initializing <= 0;
        ready_cycle  <= cycle;
      end
    end
  end

  // TRACE
  bit trace;

  initial trace = $test$plusargs("TRACE");

  always @(posedge clk) begin
    if (trace && rst_n) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (core_req_valid[c] && core_req_ready[c]) begin
          $display("%0d core %0d req op %0d id %0d addr %h last %0d", cycle, c, core_req_opcode[c],
                   core_req_id[c], core_req_addr[c], core_req_last[c]);
        end
        if (core_rsp_valid[c] && core_rsp_ready[c]) begin
          $display("%0d core %0d rsp op %0d id %0d grant %0d last %0d error %0d", cycle, c,
                   core_rsp_opcode[c], core_rsp_id[c], core_rsp_grant[c], core_rsp_last[c],
                   core_rsp_error[c]);
        end
        if (core_snp_valid[c] && core_snp_ready[c]) begin
          $display("%0d core %0d snp op %0d id %0d addr %h", cycle, c, core_snp_opcode[c],
                   core_snp_id[c], core_snp_addr[c]);
        end
        if (core_snprsp_valid[c] && core_snprsp_ready[c]) begin
          $display("%0d core %0d snprsp resp %0d id %0d last %0d", cycle, c, core_snprsp_resp[c],
                   core_snprsp_id[c], core_snprsp_last[c]);
        end
      end
      if (m_axi_arvalid && m_axi_arready) begin
        $display("%0d axi AR id %h addr %h", cycle, m_axi_arid, m_axi_araddr);
      end
      if (m_axi_rvalid && m_axi_rready) begin
        $display("%0d axi R id %h last %0d resp %0d", cycle, m_axi_rid, m_axi_rlast, m_axi_rresp);
      end
      if (m_axi_awvalid && m_axi_awready) begin
        $display("%0d axi AW id %h addr %h", cycle, m_axi_awid, m_axi_awaddr);
      end
      if (m_axi_bvalid && m_axi_bready) $display("%0d axi B id %h", cycle, m_axi_bid);
    end
  end

  // HELPERS
  task automatic tick(input int cycles = 1);
    /*verilator no_inline_task*/
    repeat (cycles) @(posedge clk);
  endtask

  task automatic apply_reset(input int cycles = 8);
    /*verilator no_inline_task*/
    rst_n <= 0;
    tick(cycles);
    for (int c = 0; c < NUM_CORES; c++) cmd_q[c].delete();
    reset_all();
    rst_n <= 1;
    tick();
  endtask

  task automatic wait_ready();
    /*verilator no_inline_task*/
    int waited;
    waited = 0;
    while (!l2_ready) begin
      tick();
      waited++;
      if (waited > 8 * SETS_PER_BANK + 4000) fail("l2_ready did not rise after reset");
    end
  endtask

  task automatic wait_idle(input int timeout = 200_000);
    /*verilator no_inline_task*/
    int waited;
    waited = 0;
    while (!all_idle()) begin
      tick();
      waited++;
      if (waited > timeout) begin
        $display("rsp valid %b ready %b snp valid %b ready %b req valid %b ready %b",
                 core_rsp_valid, core_rsp_ready, core_snp_valid, core_snp_ready, core_req_valid,
                 core_req_ready);
        fail($sformatf(
             "cycle %0d: cores not idle after %0d cycles (outstanding %0d %0d %0d %0d)",
             cycle,
             timeout,
             outstanding[0],
             outstanding[1],
             outstanding[2],
             outstanding[3]
             ));
      end
    end
  endtask

  function automatic cmd_t new_cmd(input cmd_kind_e kind, input line_t line);
    /*verilator no_inline_task*/
    cmd_t cmd;
    cmd = empty_cmd();
    cmd.kind = kind;
    cmd.addr = addr_of(line);
    cmd.pc = 12'($urandom);
    cmd.word = $urandom_range(WORDS_PER_LINE - 1);
    cmd.data = {$urandom, $urandom};
    return cmd;
  endfunction

  task automatic run(input int core, input cmd_t cmd, output result_t result);
    /*verilator no_inline_task*/
    int seq;
    int waited;
    seq = push_cmd(core, cmd);
    waited = 0;
    while (!results[core][seq].done) begin
      tick();
      waited++;
      if (waited > 100_000)
        fail($sformatf("core %0d command %s on %h never completed", core, cmd.kind.name(), cmd.addr
             ));
    end
    result = results[core][seq];
  endtask

  task automatic load(input int core, input line_t line, output result_t result);
    /*verilator no_inline_task*/
    run(core, new_cmd(CMD_LOAD, line), result);
  endtask

  task automatic store(input int core, input line_t line, output result_t result);
    /*verilator no_inline_task*/
    run(core, new_cmd(CMD_STORE, line), result);
  endtask

  task automatic evict(input int core, input line_t line, output result_t result);
    /*verilator no_inline_task*/
    run(core, new_cmd(CMD_EVICT, line), result);
  endtask

  task automatic clean(input int core, input line_t line, input bit invalid,
                       output result_t result);
    /*verilator no_inline_task*/
    run(core, new_cmd(invalid ? CMD_CLEAN_INVALID : CMD_CLEAN_SHARED, line), result);
  endtask

  task automatic atomic(input int core, input logic [ADDR_W-1:0] addr, input logic [3:0] op,
                        input bit size64, input logic [63:0] operand, input logic [63:0] swap,
                        output result_t result);
    /*verilator no_inline_task*/
    cmd_t cmd;
    cmd = new_cmd(CMD_ATOMIC, line_of_addr(addr));
    cmd.addr = addr;
    cmd.amo_op = op;
    cmd.size64 = size64;
    cmd.data = operand;
    cmd.swap = swap;
    run(core, cmd, result);
  endtask

  task automatic raw(input int core, input logic [3:0] opcode, input line_t line,
                     output result_t result);
    /*verilator no_inline_task*/
    cmd_t cmd;
    cmd = new_cmd(CMD_RAW, line);
    cmd.opcode = opcode;
    run(core, cmd, result);
  endtask

  function automatic void expect_state(input int core, input line_t line, input mesi_e state,
                                       input string what);
    /*verilator no_inline_task*/
    expect_true(state_of(core, line) == state, $sformatf(
                "%s: core %0d line %h is %s, expected %s",
                what,
                core,
                line,
                state_of(
                    core, line
                ).name(),
                state.name()
                ));
  endfunction

  function automatic void expect_result(input result_t result, input rsp_op_e op,
                                        input grant_e grant, input string what);
    /*verilator no_inline_task*/
    expect_true(result.rsp_op == op && result.grant == grant && !result.error, $sformatf(
                "%s: response op %s grant %s error %0d, expected %s grant %s",
                what,
                result.rsp_op.name(),
                result.grant.name(),
                result.error,
                op.name(),
                grant.name()
                ));
  endfunction

  int fresh_count = 0;

  function automatic line_t fresh_line();
    /*verilator no_inline_task*/
    fresh_count++;
    return make_line(
        fresh_count % NUM_BANKS, (fresh_count * 7) % SETS_PER_BANK, 64'h2000 + fresh_count
    );
  endfunction

  task automatic wait_snoop(input int core, input line_t line);
    /*verilator no_inline_task*/
    int waited;
    waited = 0;
    while (!(core_snp_valid[core] && line_of_addr(
        core_snp_addr[core]
    ) == line)) begin
      tick();
      waited++;
      if (waited > 20_000) fail($sformatf("no snoop to core %0d for line %h", core, line));
    end
  endtask

  task automatic wait_request(input int core, input logic [3:0] opcode);
    /*verilator no_inline_task*/
    int waited;
    waited = 0;
    do begin
      tick();
      waited++;
      if (waited > 20_000) fail($sformatf("core %0d request %0d never accepted", core, opcode));
    end while (!(core_req_valid[core] && core_req_ready[core] && core_req_last[core] &&
                 core_req_opcode[core] == opcode));
  endtask

  // APB
  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output bit error);
    /*verilator no_inline_task*/
    u_apb.read(addr, data, error);
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data, output bit error);
    /*verilator no_inline_task*/
    u_apb.write(addr, data, 4'hF, error);
  endtask

  task automatic apb_expect(input logic [11:0] addr, input logic [31:0] expected,
                            input string what);
    /*verilator no_inline_task*/
    logic [31:0] data;
    bit error;
    apb_read(addr, data, error);
    expect_true(
        !error && data == expected, $sformatf(
        "%s: APB read %h returned %h error %0d, expected %h", what, addr, data, error, expected));
  endtask

  // RANDOM TRAFFIC
  line_t pool[$];

  function automatic void build_pool(input bit small_footprint, input int size);
    /*verilator no_inline_task*/
    pool.delete();
    if (small_footprint) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int set = 0; set < 2; set++) begin
          for (int tag = 0; tag < size / 8; tag++) pool.push_back(make_line(bank, set, tag + 1));
        end
      end
    end else begin
      for (int i = 0; i < size; i++) begin
        pool.push_back(make_line(
                       $urandom_range(
                           NUM_BANKS - 1
                       ),
                       $urandom_range(
                           SETS_PER_BANK - 1
                       ),
                       $urandom_range(
                           4095) + 64'h10000 * i
                       ));
      end
    end
  endfunction

  function automatic cmd_t random_cmd();
    /*verilator no_inline_task*/
    line_t line;
    cmd_t cmd;
    int pick;
    line = ($urandom_range(3) == 0) ? pool[$urandom_range(7)] : pool[$urandom_range(pool.size()-1)];
    pick = $urandom_range(99);
    if (pick < 36) cmd = new_cmd(CMD_LOAD, line);
    else if (pick < 66) cmd = new_cmd(CMD_STORE, line);
    else if (pick < 78) cmd = new_cmd(CMD_EVICT, line);
    else if (pick < 88) begin
      int offset;
      cmd = new_cmd(CMD_ATOMIC, line);
      cmd.size64 = $urandom_range(1);
      offset = cmd.size64 ? 8 * $urandom_range(7) : 4 * $urandom_range(15);
      cmd.addr[OFFSET_W-1:0] = 6'(offset);
      cmd.amo_op = 4'($urandom_range(AMO_CAS));
      cmd.swap = {$urandom, $urandom};
      if (cmd.amo_op == AMO_CAS && $urandom_range(1)) begin
        cmd.data = amo_extract(current(line), offset, cmd.size64);
      end
    end else if (pick < 93) cmd = new_cmd(CMD_CLEAN_SHARED, line);
    else if (pick < 97) cmd = new_cmd(CMD_CLEAN_INVALID, line);
    else cmd = new_cmd(CMD_LOAD, line);
    return cmd;
  endfunction

  task automatic random_traffic(input int ops_per_core);
    /*verilator no_inline_task*/
    int remaining[NUM_CORES];
    bit busy;
    foreach (remaining[c]) remaining[c] = ops_per_core;
    do begin
      busy = 0;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (remaining[c] > 0) begin
          busy = 1;
          if (cmd_q[c].size() < 4) begin
            void'(push_cmd(c, random_cmd()));
            remaining[c]--;
          end
        end
      end
      tick();
    end while (busy);
    wait_idle();
  endtask

  // Flush every core, read every touched line back through the cores and drop it again, then
  // check memory. Memory may still be older than the latest value while the L2 holds a dirty
  // copy, so it is only required to hold some value the line really had.
  task automatic end_check();
    /*verilator no_inline_task*/
    line_t lines[$];
    int index;
    for (int c = 0; c < NUM_CORES; c++) void'(push_cmd(c, new_cmd(CMD_FLUSH, '0)));
    wait_idle();
    $display("%s: cores flushed at cycle %0d", test_name, cycle);
    foreach (touched[line]) lines.push_back(line);
    index = 0;
    foreach (lines[i]) begin
      int c;
      c = i % NUM_CORES;
      while (cmd_q[c].size() >= 4) tick();
      if (!poisoned.exists(lines[i])) void'(push_cmd(c, new_cmd(CMD_LOAD, lines[i])));
    end
    wait_idle();
    for (int c = 0; c < NUM_CORES; c++) void'(push_cmd(c, new_cmd(CMD_FLUSH, '0)));
    wait_idle();
    foreach (lines[i]) begin
      if (poisoned.exists(lines[i]) || write_error_line.exists(lines[i])) continue;
      expect_true(in_history(lines[i], memory_value(lines[i]), 0), $sformatf(
                  "end of test: memory of line %h holds a value the line never had", lines[i]));
    end

    // CleanInvalid of every line leaves memory exactly at the latest value
    foreach (lines[i]) begin
      int c;
      c = (i + 1) % NUM_CORES;
      while (cmd_q[c].size() >= 4) tick();
      if (!poisoned.exists(lines[i])) void'(push_cmd(c, new_cmd(CMD_CLEAN_INVALID, lines[i])));
    end
    wait_idle();
    foreach (lines[i]) begin
      if (poisoned.exists(lines[i]) || write_error_line.exists(lines[i])) continue;
      expect_true(
          memory_value(lines[i]) == current(lines[i]), $sformatf(
          "end of test: memory of line %h is not the latest value after CleanInvalid", lines[i]));
    end
    $display("%s: %0d lines read back, %0d memory reads, %0d memory writes", test_name,
             lines.size(), u_mem.reads_done, u_mem.writes_done);
    show_counters();
  endtask

  // Event counters are printed for information, so that a run shows which flows it reached.
  task automatic show_counters();
    /*verilator no_inline_task*/
    string names[16];
    string line;
    logic [31:0] value;
    bit error;
    names = '{
        "sram_read_hits",
        "mram_read_hits",
        "sram_write_hits",
        "mram_write_hits",
        "demand_misses",
        "write_backs",
        "memory_writes",
        "snoops",
        "back_invalidations",
        "mram_writes",
        "migrations",
        "bypasses",
        "ecc_corrected",
        "ecc_uncorrectable",
        "tag_accesses",
        "energy_pj"
    };
    line = "";
    for (int n = 0; n < 12; n++) begin
      apb_read(12'h100 + 12'(8 * n), value, error);
      line = {line, $sformatf(" %s=%0d", names[n], value)};
    end
    $display("%s: counters%s", test_name, line);
  endtask

  // DIRECTED FLOWS
  task automatic test_flows();
    /*verilator no_inline_task*/
    result_t r, r0, r1;
    line_t x;
    int snoops_before;
    int seq0, seq1;

    // ReadShared miss with no other holder, then a second reader
    x = fresh_line();
    load(0, x, r);
    expect_result(r, RSP_DATA, GRANT_E, "ReadShared miss, no holder");
    snoops_before = snoops_of(0, x);
    load(1, x, r);
    expect_result(r, RSP_DATA, GRANT_S, "ReadShared with an E holder");
    expect_true(snoops_of(0, x) == snoops_before + 1, "E holder was not snooped");
    expect_state(0, x, MESI_S, "E holder after SnpShared");

    // ReadShared from a dirty exclusive holder
    x = fresh_line();
    store(2, x, r);
    expect_result(r, RSP_DATA, GRANT_E, "ReadUnique miss");
    expect_state(2, x, MESI_M, "store after ReadUnique");
    load(3, x, r);
    expect_result(r, RSP_DATA, GRANT_S, "ReadShared with an M holder");
    expect_state(2, x, MESI_S, "M holder after SnpShared");
    load(0, x, r);
    expect_result(r, RSP_DATA, GRANT_S, "ReadShared with two S holders");

    // ReadShared hit in the L2 after the only holder left
    x = fresh_line();
    load(0, x, r);
    evict(0, x, r);
    expect_result(r, RSP_ACK, GRANT_I, "Evict");
    snoops_before = snoops_of(0, x);
    load(1, x, r);
    expect_result(r, RSP_DATA, GRANT_E, "ReadShared hit, no holder");
    expect_true(snoops_of(0, x) == snoops_before, "evicted core was snooped");

    // ReadUnique invalidates every other holder
    x = fresh_line();
    load(0, x, r);
    load(1, x, r);
    load(2, x, r);
    store(3, x, r);
    expect_result(r, RSP_DATA, GRANT_E, "ReadUnique with three S holders");
    for (int c = 0; c < 3; c++) expect_state(c, x, MESI_I, "S holder after ReadUnique");

    // CleanUnique answered with Ack
    x = fresh_line();
    load(0, x, r);
    load(1, x, r);
    store(0, x, r);
    expect_result(r, RSP_ACK, GRANT_E, "CleanUnique with the copy held");
    expect_state(1, x, MESI_I, "other S holder after CleanUnique");
    expect_state(0, x, MESI_M, "CleanUnique requester after store");

    // CleanUnique answered with Data after the copy was lost on the way
    x = fresh_line();
    load(0, x, r);
    load(1, x, r);
    snoop_hold[0] = 1;
    seq1 = push_cmd(1, new_cmd(CMD_STORE, x));
    wait_snoop(0, x);
    seq0 = push_cmd(0, new_cmd(CMD_STORE, x));
    wait_request(0, REQ_CLEAN_UNIQUE);
    snoop_hold[0] = 0;
    wait_idle();
    r0 = results[0][seq0];
    r1 = results[1][seq1];
    expect_result(r1, RSP_ACK, GRANT_E, "CleanUnique that won");
    expect_result(r0, RSP_DATA, GRANT_E, "CleanUnique after losing the copy");
    expect_state(0, x, MESI_M, "CleanUnique-with-data requester");
    expect_state(1, x, MESI_I, "first writer after the second CleanUnique");

    // WriteBack taken
    x = fresh_line();
    store(0, x, r);
    evict(0, x, r);
    expect_result(r, RSP_ACK, GRANT_I, "WriteBack");
    snoops_before = snoops_of(0, x);
    load(1, x, r);
    expect_result(r, RSP_DATA, GRANT_E, "ReadShared after WriteBack");
    expect_true(snoops_of(0, x) == snoops_before, "core snooped after its WriteBack was taken");

    // WriteBack crossing a SnpShared
    crossing_writeback(fresh_line(), 0, 1, 2);

    // Evict
    x = fresh_line();
    load(0, x, r);
    evict(0, x, r);
    snoops_before = snoops_of(0, x);
    store(1, x, r);
    expect_result(r, RSP_DATA, GRANT_E, "ReadUnique after Evict");
    expect_true(snoops_of(0, x) == snoops_before, "core snooped after its Evict");

    // Atomics of every operation and size, with the requester or another core holding the line
    for (int op = 0; op <= AMO_CAS; op++) begin
      for (int size64 = 0; size64 < 2; size64++) begin
        for (int variant = 0; variant < 3; variant++) begin
          int core, other, offset;
          logic [63:0] operand;
          x = fresh_line();
          core = (op + size64 + variant) % NUM_CORES;
          other = (core + 1) % NUM_CORES;
          if (variant == 0) store(core, x, r);
          if (variant == 1) store(other, x, r);
          if (variant == 2) begin
            load(core, x, r);
            load(other, x, r);
          end
          offset  = size64 ? 8 * $urandom_range(7) : 4 * $urandom_range(15);
          operand = {$urandom, $urandom};
          if (op == AMO_CAS && variant != 1) operand = amo_extract(current(x), offset, size64);
          atomic(core, addr_of(x) + offset, 4'(op), size64, operand, {$urandom, $urandom}, r);
          expect_true(r.rsp_op == RSP_ATOMIC && !r.error, $sformatf(
                      "Atomic op %0d size64 %0d: response %s error %0d",
                      op,
                      size64,
                      r.rsp_op.name(),
                      r.error
                      ));
          expect_state(core, x, MESI_I, "Atomic requester afterwards");
          expect_state(other, x, MESI_I, "other holder after Atomic");
          load(other, x, r);
        end
      end
    end

    // CleanShared with a dirty exclusive holder
    x = fresh_line();
    store(0, x, r);
    clean(1, x, 0, r);
    expect_result(r, RSP_ACK, GRANT_I, "CleanShared");
    expect_state(0, x, MESI_S, "M holder after SnpClean");
    expect_true(memory_value(x) == current(x), $sformatf(
                "CleanShared: memory of line %h is not the latest value", x));

    // CleanShared by the dirty holder itself
    x = fresh_line();
    store(2, x, r);
    clean(2, x, 0, r);
    expect_true(memory_value(x) == current(x), $sformatf(
                "CleanShared by the owner: memory of line %h is not the latest value", x));

    // CleanInvalid with dirty data in the L2 and two S holders
    x = fresh_line();
    store(0, x, r);
    load(1, x, r);
    clean(2, x, 1, r);
    expect_result(r, RSP_ACK, GRANT_I, "CleanInvalid");
    expect_state(0, x, MESI_I, "holder after CleanInvalid");
    expect_state(1, x, MESI_I, "holder after CleanInvalid");
    expect_true(memory_value(x) == current(x), $sformatf(
                "CleanInvalid: memory of line %h is not the latest value", x));

    // Reserved opcodes, reserved atomic operations and misaligned atomics
    for (int opcode = 8; opcode < 16; opcode++) begin
      x = fresh_line();
      raw(opcode % NUM_CORES, 4'(opcode), x, r);
      expect_true(r.rsp_op == RSP_ACK && r.error, $sformatf("opcode %0d not refused", opcode));
    end
    x = fresh_line();
    store(0, x, r);
    evict(0, x, r);
    for (int op = AMO_CAS + 1; op < 16; op++) begin
      atomic(1, addr_of(x) + 8, 4'(op), 1, 64'hFFFF, 0, r);
      expect_true(r.rsp_op == RSP_ACK && r.error, $sformatf("atomic op %0d not refused", op));
    end
    atomic(1, addr_of(x) + 4, AMO_SWAP, 1, 64'h1234, 0, r);
    expect_true(r.rsp_op == RSP_ACK && r.error, "misaligned 64-bit atomic not refused");
    atomic(2, addr_of(x) + 2, AMO_ADD, 0, 64'h1, 0, r);
    expect_true(r.rsp_op == RSP_ACK && r.error, "misaligned 32-bit atomic not refused");
    load(3, x, r);

    wait_idle();
    end_check();
  endtask

  // A WriteBack sent while a SnpShared for the line is held at the writer, so the bank decides
  // the read first and must drop the WriteBack and the writer's presence.
  task automatic crossing_writeback(input line_t x, input int writer, input int reader,
                                    input int third);
    /*verilator no_inline_task*/
    result_t r;
    int seq_read, seq_write, before_writer, before_reader;
    store(writer, x, r);
    snoop_hold[writer] = 1;
    seq_read = push_cmd(reader, new_cmd(CMD_LOAD, x));
    wait_snoop(writer, x);
    seq_write = push_cmd(writer, new_cmd(CMD_EVICT, x));
    wait_request(writer, REQ_WRITE_BACK);
    snoop_hold[writer] = 0;
    wait_idle();
    expect_result(results[reader][seq_read], RSP_DATA, GRANT_S, "ReadShared crossing WriteBack");
    expect_result(results[writer][seq_write], RSP_ACK, GRANT_I, "WriteBack crossing SnpShared");
    before_writer = snoops_of(writer, x);
    before_reader = snoops_of(reader, x);
    store(third, x, r);
    expect_true(snoops_of(reader, x) == before_reader + 1, "reader not snooped by ReadUnique");
    expect_true(snoops_of(writer, x) == before_writer, $sformatf(
                "core %0d still listed for line %h after its WriteBack was dropped", writer, x));
    atomic(reader, addr_of(x), AMO_ADD, 1, 1, 0, r);
    expect_true(snoops_of(writer, x) == before_writer, $sformatf(
                "core %0d snooped by an Atomic after its WriteBack was dropped", writer));
  endtask

  // REVIEW CASES
  int lock_owner = -1;
  int lock_count = 0;

  task automatic lock_worker(input int core, input int iterations, input line_t lock,
                             input line_t counter);
    /*verilator no_inline_task*/
    result_t r;
    cmd_t cmd;
    int done;
    done = 0;
    while (done < iterations) begin
      cmd = new_cmd(CMD_LOAD, lock);
      cmd.word = 0;
      run(core, cmd, r);
      if (r.data != 0) begin
        tick($urandom_range(8));
        continue;
      end

      // the core holds the lock line when it tries the compare-and-swap
      atomic(core, addr_of(lock), AMO_CAS, 1, 64'd0, 64'd1 + core, r);
      if (r.data != 0) continue;
      expect_true(lock_owner < 0, $sformatf(
                  "lock taken by core %0d while core %0d owns it", core, lock_owner));
      lock_owner = core;

      cmd = new_cmd(CMD_LOAD, counter);
      cmd.word = 0;
      run(core, cmd, r);
      cmd = new_cmd(CMD_STORE, counter);
      cmd.word = 0;
      cmd.data = r.data + 1;
      run(core, cmd, r);
      lock_count++;

      // release with an atomic while holding the line, or with a plain store
      lock_owner = -1;
      cmd = new_cmd(CMD_LOAD, lock);
      run(core, cmd, r);
      if (done % 2 == 0) begin
        atomic(core, addr_of(lock), AMO_SWAP, 1, 64'd0, 0, r);
        expect_true(r.data == 64'd1 + core, $sformatf(
                    "core %0d released a lock holding %h", core, r.data));
      end else begin
        cmd = new_cmd(CMD_STORE, lock);
        cmd.word = 0;
        cmd.data = 0;
        run(core, cmd, r);
      end
      done++;
    end
  endtask

  task automatic test_o3_lock();
    /*verilator no_inline_task*/
    line_t lock, counter;
    result_t r;
    cmd_t cmd;
    int iterations;
    if (!$value$plusargs("ITERATIONS=%d", iterations)) iterations = 12;
    lock = fresh_line();
    counter = fresh_line();
    atomic(0, addr_of(lock), AMO_SWAP, 1, 0, 0, r);
    atomic(0, addr_of(counter), AMO_SWAP, 1, 0, 0, r);
    fork
      lock_worker(0, iterations, lock, counter);
      lock_worker(1, iterations, lock, counter);
      lock_worker(2, iterations, lock, counter);
      lock_worker(3, iterations, lock, counter);
    join
    cmd = new_cmd(CMD_LOAD, counter);
    cmd.word = 0;
    run(0, cmd, r);
    expect_true(r.data == 64'(lock_count) && lock_count == NUM_CORES * iterations, $sformatf(
                "lock test: counter %0d after %0d critical sections", r.data, lock_count));
    end_check();
  endtask

  task automatic test_o4_same_cycle();
    /*verilator no_inline_task*/
    int rounds;
    if (!$value$plusargs("ITERATIONS=%d", rounds)) rounds = 16;
    for (int round = 0; round < rounds; round++) begin
      line_t x;
      int first, second, cores;
      int seq[NUM_CORES];
      bit in_round[NUM_CORES];
      x = fresh_line();
      cores = (round % 2 == 0) ? 2 : 4;
      first = round % NUM_CORES;
      second = (first + 1 + round / 4) % NUM_CORES;
      if (second == first) second = (first + 1) % NUM_CORES;
      foreach (in_round[c]) in_round[c] = (cores == 4) || c == first || c == second;

      // every chosen core misses on the line in the same cycle
      for (int c = 0; c < NUM_CORES; c++) begin
        if (in_round[c]) seq[c] = push_cmd(c, new_cmd(CMD_LOAD, x));
      end
      wait_idle();
      for (int c = 0; c < NUM_CORES; c++) begin
        if (in_round[c]) begin
          expect_true(results[c][seq[c]].rsp_op == RSP_DATA, "same-cycle ReadShared");
          if (results[c][seq[c]].grant == GRANT_E) begin
            for (int k = 0; k < NUM_CORES; k++) begin
              expect_true(k == c || !in_round[k] || results[k][seq[k]].grant != GRANT_E, $sformatf(
                          "line %h: cores %0d and %0d both granted E", x, c, k));
            end
          end
        end
      end

      // then all of them store in the same cycle
      for (int c = 0; c < NUM_CORES; c++) begin
        if (in_round[c]) seq[c] = push_cmd(c, new_cmd(CMD_STORE, x));
      end
      wait_idle();
    end
    end_check();
  endtask

  task automatic test_o5(input bit power);
    /*verilator no_inline_task*/
    result_t r;
    pwr_outcome_e outcome;
    int cycles;
    for (int i = 0; i < 4; i++) crossing_writeback(fresh_line(), i, (i + 1) % 4, (i + 2) % 4);
    if (power) begin
      for (int c = 0; c < NUM_CORES; c++) void'(push_cmd(c, new_cmd(CMD_FLUSH, '0)));
      wait_idle();
      tick(100);
      u_pwr.request(60_000, outcome, cycles);
      expect_true(
          outcome == PWR_ACCEPT, $sformatf(
          "power-down after the cores flushed: outcome %s after %0d cycles", outcome.name(), cycles
          ));
      $display("%s: power-down accepted after %0d cycles", test_name, cycles);
      u_pwr.release_request();
      tick(10);
    end else begin
      end_check();
    end
  endtask

  // RESET UNDER TRAFFIC
  task automatic test_reset();
    /*verilator no_inline_task*/
    result_t r;
    int seq;
    int resets;
    if (!$value$plusargs("ITERATIONS=%d", resets)) resets = 2;
    build_pool(SETS_PER_BANK <= 64, 192);
    for (int round = 0; round < resets; round++) begin
      int run_cycles;
      run_cycles = 500 + $urandom_range(3000);
      for (int i = 0; i < run_cycles; i++) begin
        for (int c = 0; c < NUM_CORES; c++) begin
          if (cmd_q[c].size() < 4) void'(push_cmd(c, random_cmd()));
        end
        tick();
      end

      // reset in mid-traffic, with a request waiting at core 0 for the first ready cycle
      rst_n <= 0;
      tick(6);
      for (int c = 0; c < NUM_CORES; c++) cmd_q[c].delete();
      reset_all();
      eager_after_reset[0] = 1;
      seq = push_cmd(0, new_cmd(CMD_LOAD, pool[$urandom_range(pool.size()-1)]));
      rst_n <= 1;
      do tick(); while (!l2_ready);
      expect_true(core_req_valid[0] && core_req_ready[0], $sformatf(
                  "request presented in the first l2_ready cycle was not accepted (valid %0d)",
                  core_req_valid[0]
                  ));
      eager_after_reset[0] = 0;
      $display("%s: reset %0d after %0d cycles of traffic, l2_ready after %0d cycles", test_name,
               round, run_cycles, cycle - reset_release_cycle);
      wait_idle();
      expect_result(results[0][seq], RSP_DATA, results[0][seq].grant, "first request after reset");
    end
    $display("%s: traffic after the last reset", test_name);
    random_traffic(300);
    end_check();
  endtask

  // REGISTERS
  typedef enum int {
    REG_RW,
    REG_RO,
    REG_W1C,
    REG_CLEAR  // any write clears it
  } reg_access_e;

  typedef struct {
    logic [11:0]         addr;
    string               name;
    reg_access_e access;
    logic [31:0]         reset;
    logic [31:0]         mask;
  } reg_t;

  reg_t regs[$];

  function automatic void add_reg(input logic [11:0] addr, input string name,
                                  input reg_access_e access, input logic [31:0] reset,
                                  input logic [31:0] mask);
    /*verilator no_inline_task*/
    regs.push_back('{addr: addr, name: name, access : access, reset: reset, mask: mask});
  endfunction

  function automatic void build_reg_map();
    /*verilator no_inline_task*/
    regs.delete();
    add_reg(12'h000, "ID", REG_RO, 32'h4254_4C32, '1);
    add_reg(12'h004, "CONFIG", REG_RO, 32'(SETS_PER_BANK) | (4 << 16) | (16 << 20), '1);
    add_reg(12'h008, "CTRL", REG_RW, 0, 32'hF);
    add_reg(12'h00C, "STATUS", REG_RO, 32'h1, '1);
    add_reg(12'h010, "WQ_THRESHOLD", REG_RW, 12, 32'h1F);
    add_reg(12'h014, "RETRY_LIMIT", REG_RW, 3, 32'h7);
    add_reg(12'h018, "WINDOW", REG_RW, 20, 32'hFF);
    add_reg(12'h01C, "MIGRATE_THRESHOLD", REG_RW, 3, 32'h3);
    add_reg(12'h020, "GATE_IDLE", REG_RW, 64, 32'hFFFF);
    add_reg(12'h024, "SCRUB_INTERVAL", REG_RW, 32'h10000, '1);
    add_reg(12'h028, "INC", REG_RW, 32'h030201, 32'hFF_FFFF);
    add_reg(12'h030, "E_SRAM_RD", REG_RW, 180, 32'hFFFF);
    add_reg(12'h034, "E_SRAM_WR", REG_RW, 180, 32'hFFFF);
    add_reg(12'h038, "E_MRAM_RD", REG_RW, 80, 32'hFFFF);
    add_reg(12'h03C, "E_MRAM_WR", REG_RW, 690, 32'hFFFF);
    add_reg(12'h040, "E_TAG_RD", REG_RW, 10, 32'hFFFF);
    add_reg(12'h044, "E_TAG_WR", REG_RW, 10, 32'hFFFF);
    add_reg(12'h048, "E_MEM_RD", REG_RW, 2000, 32'hFFFF);
    add_reg(12'h04C, "E_MEM_WR", REG_RW, 2000, 32'hFFFF);
    for (int c = 0; c < NUM_CORES; c++) begin
      add_reg(12'h050 + 12'(4 * c), $sformatf("WAY_MASK%0d", c), REG_RW, 32'h0FFF_000F,
              32'h0FFF_000F);
    end
    add_reg(12'h060, "MAINT_CMD", REG_RW, 0, 32'hF);  // start is never written here
    add_reg(12'h064, "MAINT_ADDR_LO", REG_RW, 0, '1);
    add_reg(12'h068, "MAINT_ADDR_HI", REG_RW, 0, 32'h3FF);
    add_reg(12'h070, "PAIR_GATE", REG_RW, 0, 32'h0);  // gating is not exercised here
    add_reg(12'h074, "PAIR_STATUS", REG_RO, 0, '1);
    add_reg(12'h080, "INT_STATUS", REG_W1C, 0, 32'h7F);
    add_reg(12'h084, "INT_ENABLE", REG_RW, 0, 32'h7F);
    add_reg(12'h090, "ERR_ADDR_LO", REG_RO, 0, '1);
    add_reg(12'h094, "ERR_ADDR_HI", REG_RO, 0, '1);
    add_reg(12'h098, "ERR_INFO", REG_RO, 0, '1);
    add_reg(12'h09C, "ERR_COUNT", REG_CLEAR, 0, '1);
    add_reg(12'h0A0, "PRED_INDEX", REG_RW, 0, 32'h3FF);
    add_reg(12'h0A4, "PRED_DATA0", REG_RO, 0, '1);
    add_reg(12'h0A8, "PRED_DATA1", REG_RO, 0, '1);
    add_reg(12'h0AC, "PRED_DATA2", REG_RO, 0, '1);
    for (int n = 0; n < 16; n++) begin
      add_reg(12'h100 + 12'(8 * n), $sformatf("EVENT_LO%0d", n), REG_RW, 0, '1);
      add_reg(12'h104 + 12'(8 * n), $sformatf("EVENT_HI%0d", n), REG_RW, 0, '1);
    end
  endfunction

  task automatic test_regs();
    /*verilator no_inline_task*/
    logic [31:0] data;
    bit error;
    logic [11:0] unmapped[$];
    logic [31:0] patterns[3];
    build_reg_map();

    // reset values
    foreach (regs[i]) apb_expect(regs[i].addr, regs[i].reset, {"reset value of ", regs[i].name});
    expect_true(irq == 0, "irq high after reset");

    // RW registers read back as written, within their fields
    patterns = '{32'hFFFF_FFFF, 32'hA5A5_5A5A, 32'h0000_0000};
    foreach (regs[i]) begin
      if (regs[i].access != REG_RW || regs[i].name == "CTRL") continue;
      foreach (patterns[p]) begin
        logic [31:0] pattern;
        pattern = patterns[p] & (regs[i].name == "MAINT_CMD" ? 32'hF : 32'hFFFF_FFFF);
        if (regs[i].name == "PAIR_GATE") pattern = 0;
        apb_write(regs[i].addr, pattern, error);
        expect_true(!error, {"pslverr on a write to ", regs[i].name});
        apb_expect(regs[i].addr, pattern & regs[i].mask, {"read back of ", regs[i].name});
      end
      apb_write(regs[i].addr, regs[i].reset, error);
    end

    // CTRL last, because its bits start engines
    foreach (patterns[p]) begin
      apb_write(12'h008, patterns[p], error);
      apb_expect(12'h008, patterns[p] & 32'hF, "read back of CTRL");
    end
    apb_write(12'h008, 0, error);

    // byte strobes
    apb_write(12'h024, 0, error);
    u_apb.write(12'h024, 32'h1122_3344, 4'b0101, error);
    apb_expect(12'h024, 32'h0022_0044, "SCRUB_INTERVAL after a write with pstrb 0101");
    u_apb.write(12'h024, 32'h5566_7788, 4'b1010, error);
    apb_expect(12'h024, 32'h5522_7744, "SCRUB_INTERVAL after a write with pstrb 1010");
    apb_write(12'h024, 32'h10000, error);

    // read-only registers refuse writes and keep their value
    foreach (regs[i]) begin
      if (regs[i].access != REG_RO) continue;
      apb_write(regs[i].addr, ~regs[i].reset, error);
      expect_true(error, {"no pslverr on a write to read-only ", regs[i].name});
      apb_expect(regs[i].addr, regs[i].reset, {"read-only register changed: ", regs[i].name});
    end

    // W1C with nothing set, and the log clear
    apb_write(12'h080, 32'h7F, error);
    expect_true(!error, "pslverr on a write to INT_STATUS");
    apb_expect(12'h080, 0, "INT_STATUS after writing ones");
    apb_write(12'h09C, 32'h1234, error);
    expect_true(!error, "pslverr on a write to ERR_COUNT");
    apb_expect(12'h09C, 0, "ERR_COUNT after a clearing write");

    // unmapped addresses
    unmapped = '{
        12'h02C,
        12'h06C,
        12'h078,
        12'h07C,
        12'h088,
        12'h08C,
        12'h0B0,
        12'h0FC,
        12'h180,
        12'h200,
        12'h7F0,
        12'hFFC
    };
    foreach (unmapped[i]) begin
      apb_read(unmapped[i], data, error);
      expect_true(error && data == 0, $sformatf(
                  "unmapped read %h: data %h pslverr %0d", unmapped[i], data, error));
      apb_write(unmapped[i], 32'hFFFF_FFFF, error);
      expect_true(error, $sformatf("unmapped write %h: no pslverr", unmapped[i]));
    end

    // nothing moved, apart from the counters that CTRL may have started
    foreach (regs[i]) begin
      if (regs[i].addr >= 12'h100) continue;
      if (regs[i].access == REG_RW || regs[i].access == REG_RO) begin
        apb_expect(regs[i].addr, regs[i].reset, {"final value of ", regs[i].name});
      end
    end
    expect_true(irq == 0, "irq high at the end of the register test");
  endtask

  // LATENCY
  task automatic test_latency();
    /*verilator no_inline_task*/
    result_t r;
    int sram_worst, mram_worst;
    logic [31:0] hits_sram_before, hits_mram_before, hits_sram_after, hits_mram_after;
    bit error;
    sram_worst = 0;
    mram_worst = 0;
    apb_read(12'h100, hits_sram_before, error);
    apb_read(12'h108, hits_mram_before, error);
    for (int i = 0; i < 4; i++) begin
      line_t x;

      // a store miss fills SRAM, the WriteBack updates it
      x = fresh_line();
      store(i % NUM_CORES, x, r);
      evict(i % NUM_CORES, x, r);
      tick(400);
      load((i + 1) % NUM_CORES, x, r);
      expect_result(r, RSP_DATA, GRANT_E, "SRAM read hit");
      if (r.latency > sram_worst) sram_worst = r.latency;
      evict((i + 1) % NUM_CORES, x, r);

      // a load miss fills MRAM
      x = fresh_line();
      load(i % NUM_CORES, x, r);
      evict(i % NUM_CORES, x, r);
      tick(400);
      load((i + 2) % NUM_CORES, x, r);
      expect_result(r, RSP_DATA, GRANT_E, "MRAM read hit");
      if (r.latency > mram_worst) mram_worst = r.latency;
      evict((i + 2) % NUM_CORES, x, r);
      tick(400);
    end
    apb_read(12'h100, hits_sram_after, error);
    apb_read(12'h108, hits_mram_after, error);
    $display("LATENCY sram_hit=%0d mram_hit=%0d", sram_worst, mram_worst);
    $display("%s: event counters saw %0d SRAM and %0d MRAM read hits", test_name,
             hits_sram_after - hits_sram_before, hits_mram_after - hits_mram_before);
    expect_true(sram_worst <= 12, $sformatf("SRAM read hit latency %0d, target 12", sram_worst));
    expect_true(mram_worst <= 24, $sformatf("MRAM read hit latency %0d, target 24", mram_worst));
  endtask

  // DATA ERRORS
  // Three flipped bits in every MRAM row of the line's set make a clean line uncorrectable. The
  // read must still return memory's data, and INT_STATUS must report the error.
  task automatic test_ecc_errors();
    /*verilator no_inline_task*/
    result_t r;
    line_t x;
    logic [bt_pkg::ADDR_W-1:0] addr;
    logic [bt_pkg::MRAM_ROW_W-1:0] mask;
    logic [31:0] data;
    bit error;
    int bank, set, macro, first_row, waited;

    x = fresh_line();
    load(0, x, r);
    expect_result(r, RSP_DATA, GRANT_E, "load miss that fills MRAM");
    evict(0, x, r);
    tick(400);

    addr = {x, 6'b0};
    bank = int'(bt_pkg::bank_of(addr));
    set = int'(addr >> 8) % SETS_PER_BANK;
    macro = bank * 8 + set % 4;
    first_row = (set / 4) * bt_pkg::MRAM_WAYS;
    mask = '0;
    mask[3] = 1'b1;
    mask[100] = 1'b1;
    mask[300] = 1'b1;
    for (int way = 0; way < bt_pkg::MRAM_WAYS; way++) begin
      bt_mram_inject_pkg::flip_stored(macro, first_row + way, mask);
      tick(1);
    end
    tick(2);

    load(1, x, r);
    expect_result(r, RSP_DATA, GRANT_E, "read of a clean line with an uncorrectable MRAM error");
    expect_true(!r.poison, "clean line with an uncorrectable error was returned poisoned");
    waited = 0;
    do begin
      apb_read(12'h080, data, error);
      waited++;
    end while (!data[1] && waited < 200);
    expect_true(data[1], "INT_STATUS.ecc_uncorrectable not set after an uncorrectable MRAM error");
    apb_write(12'h080, 32'h3, error);
    evict(1, x, r);
    end_check();
  endtask

  // MEMORY ERRORS
  task automatic test_axi_errors();
    /*verilator no_inline_task*/
    result_t r;
    line_t x;
    logic [31:0] data;
    bit error;
    int waited;

    // a read error on either beat poisons the fill
    for (int beat = 0; beat < 2; beat++) begin
      do x = fresh_line(); while (int'(x[0]) != beat);
      u_mem.inject_read_error(x);
      load(beat, x, r);
      expect_true(r.rsp_op == RSP_DATA && r.poison, $sformatf(
                  "read error on beat %0d: response %s poison %0d", beat, r.rsp_op.name(), r.poison
                  ));
      evict(beat, x, r);
    end

    // a write error sets axi_write_error and raises irq when enabled
    apb_write(12'h084, 32'h8, error);
    x = fresh_line();
    u_mem.inject_write_error(x);
    store(2, x, r);
    clean(3, x, 0, r);
    expect_result(r, RSP_ACK, GRANT_I, "CleanShared with a write error");
    waited = 0;
    do begin
      apb_read(12'h080, data, error);
      waited++;
    end while (!data[3] && waited < 200);
    expect_true(data[3], "INT_STATUS.axi_write_error not set after a BRESP error");
    tick(2);
    expect_true(irq, "irq low with axi_write_error set and enabled");
    apb_write(12'h080, 32'h8, error);
    apb_expect(12'h080, 0, "INT_STATUS after clearing axi_write_error");
    tick(2);
    expect_true(!irq, "irq high after INT_STATUS was cleared");
    apb_write(12'h084, 0, error);
    end_check();
  endtask

  // REGISTERS SHARED BY THE TEST FILES
  localparam logic [11:0] CTRL_ADDR = 12'h008;
  localparam logic [11:0] ERR_INFO_ADDR = 12'h098;
  localparam int INT_ECC_UNCORRECTABLE = 1;
  localparam logic [11:0] SCRUB_INTERVAL_ADDR = 12'h024;
  localparam logic [11:0] STATUS_ADDR = 12'h00C;

  `include "tb_array_energy.svh"
  `include "tb_top_events.svh"
  `include "tb_top_checks.svh"
  `include "tb_top_bandwidth.svh"
  `include "tb_top_power.svh"
  `include "tb_top_place.svh"
  `include "tb_top_maint.svh"
  `include "tb_top_migrate.svh"

  // CLOCK GATING
  // Bank clock edges are counted through the banks' clock ports, so a gated run can show that
  // the clocks really stopped.
  longint bank_clock_edges[NUM_BANKS];

  initial foreach (bank_clock_edges[b]) bank_clock_edges[b] = 0;

  always @(posedge u_dut.g_bank[0].u_bank.clk) bank_clock_edges[0]++;
  always @(posedge u_dut.g_bank[1].u_bank.clk) bank_clock_edges[1]++;
  always @(posedge u_dut.g_bank[2].u_bank.clk) bank_clock_edges[2]++;
  always @(posedge u_dut.g_bank[3].u_bank.clk) bank_clock_edges[3]++;

  task automatic enable_clock_gating();
    /*verilator no_inline_task*/
    int gate_idle;
    bit error;
    if (!$value$plusargs("GATE_IDLE=%d", gate_idle)) gate_idle = 4;
    apb_write(12'h020, 32'(gate_idle), error);
    apb_write(12'h008, 32'h8, error);
    $display("%s: CTRL.clock_gate_en set, GATE_IDLE %0d", test_name, gate_idle);
  endtask

  function automatic void report_clock_gating(input longint from_cycle);
    /*verilator no_inline_task*/
    longint gated;
    gated = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      longint stopped;
      stopped = (cycle - from_cycle) - bank_clock_edges[b];
      $display("%s: bank %0d clock stopped in %0d of %0d cycles", test_name, b, stopped,
               cycle - from_cycle);
      gated += stopped;
    end
    soft_check(gated > 100, $sformatf("clock gating was enabled, yet the bank clocks stopped in only %0d cycles", gated));
  endfunction

  // TEST SELECTION
  int test_ops;

  task automatic test_random();
    /*verilator no_inline_task*/
    int pool_size;
    longint gate_from;
    bit gated;
    if (!$value$plusargs("POOL=%d", pool_size)) pool_size = SETS_PER_BANK <= 64 ? 192 : 512;
    gated = $test$plusargs("CLOCK_GATE");
    if (gated) enable_clock_gating();
    if ($test$plusargs("LEARNED")) set_learned();
    gate_from = cycle;
    foreach (bank_clock_edges[b]) bank_clock_edges[b] = 0;
    build_pool(SETS_PER_BANK <= 64 || $test$plusargs("NARROW"), pool_size);
    random_traffic(test_ops);
    end_check();
    if (gated) report_clock_gating(gate_from);
    if ($test$plusargs("LEARNED")) begin
      wait_quiet();
      check_pred_data(128);
    end
  endtask

  task automatic finish_test();
    /*verilator no_inline_task*/
    tick(20);
    $display("%s: %0d reference checks, %0d cycles", test_name, check_count, cycle);
    bt_tb_pkg::check(check_count > 0, "the reference model made no check");
    bt_tb_pkg::report(test_name);
    $finish;
  endtask

  initial begin
    string name;
    int seed;
    int ops;
    int reset_cycles;
    if (!$value$plusargs("TEST=%s", name)) $fatal(1, "no +TEST=<name> given");
    if (!$value$plusargs("SEED=%d", seed) && !$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    if (!$value$plusargs("OPS=%d", ops)) ops = 1500;
    void'($urandom(seed));
    test_name = name;
    sets_per_bank = SETS_PER_BANK;
    $display("%s: SETS_PER_BANK %0d seed %0d", name, SETS_PER_BANK, seed);

    test_ops = ops;

    if (!$value$plusargs("RESET_CYCLES=%d", reset_cycles)) reset_cycles = 8;
    apply_reset(reset_cycles);
    wait_ready();
    $display("%s: l2_ready after %0d cycles", name, cycle - reset_release_cycle);

    run_test(name);
    finish_test();
  end

  // STRESS, COVERAGE, GAP AND ECC TESTS
  `include "tb_top_stress.svh"
  `include "tb_top_cover.svh"
  `include "tb_top_gaps.svh"
  `include "tb_top_ecc.svh"
  `include "tb_top_gate_wake.svh"
  `include "tb_top_restore_counters.svh"
  `include "tb_top_probe.svh"
  `include "tb_top_train_events.svh"
  `include "tb_top_replay_wake.svh"
  `include "tb_top_resets.svh"
  `include "tb_top_gate_flush.svh"
  `include "tb_top_pair_race.svh"
  `include "tb_top_move.svh"

  // Every test is a task of its own, kept out of line, and this case is the only place that
  // names them. One line per test.
  task automatic run_test(input string name);
    /*verilator no_inline_task*/
    case (name)
      "flows":               test_flows();
      "o3_lock":             test_o3_lock();
      "o4_same_cycle":       test_o4_same_cycle();
      "o5_crossing":         test_o5(0);
      "o5_power":            test_o5(1);
      "random":              test_random();
      "reset":               test_reset();
      "regs":                test_regs();
      "latency":             test_latency();
      "axi_errors":          test_axi_errors();
      "ecc_errors":          test_ecc_errors();
      "atomics":             test_atomics();
      "masks":               test_masks();
      "counters":            test_counters();
      "energy":              test_energy();
      "counter_rules":       test_counter_rules();
      "interrupts":          test_interrupts();
      "stream_hits":         test_stream_hits();
      "stream_misses":       test_stream_misses();
      "stream_rmw":          test_stream_rmw();
      "power_wake":          test_power_wake();
      "power_deny":          test_power_deny();
      "power_shadow":        test_power_shadow();
      "power_pairs":         test_power_pairs();
      "power_reset":         test_power_reset();
      "power_mshr_scrub":    test_power_mshr_scrub();
      "power_measure":       test_power_measure();
      "power_counters":      test_power_counters();
      "place":               test_place();
      "prefetch":            test_prefetch();
      "maint":               test_maint();
      "migrate_random":      test_migrate_random();
      "migrate_setway":      test_migrate_setway();
      "migrate_snoop":       test_migrate_snoop();
      "migrate_energy":      test_migrate_energy();
      "errors":              test_errors();
      "scrub":               test_scrub();
      "err_overflow":        test_err_overflow();
      "ecc_sram":            test_ecc_sram();
      "ecc_tag":             test_ecc_tag();
      "ecc_filter":          test_ecc_filter();
      "ecc_syndrome":        test_ecc_syndrome();
      "stress_all":          test_stress_all();
      "stress_power":        test_stress_power();
      "stress_hotset":       test_stress_hotset();
      "stress_race":         test_stress_race();
      "gate_scrub":          test_gate_scrub();
      "snoop_count":         test_snoop_count();
      "drain_bound":         test_drain_bound();
      "stream_misses_dirty": test_stream_misses_dirty();
      "cover_regions":       test_cover_regions();
      "gate_wake":           test_gate_wake();
      "probe_random":        test_probe_random();
      "probe_pwr_release":   test_probe_pwr_release();
      "probe_maint_pwr":     test_probe_maint_pwr();
      "probe_apb":           test_probe_apb();
      "probe_poison":        test_probe_poison();
      "probe_pair_pwr":      test_probe_pair_during_pwr();
      "probe_reset_mid_ops": test_probe_reset_mid_ops();
      "probe_clean_ack":     test_probe_clean_ack();
      "train_reads":         test_train_reads();
      "evict_events":        test_evict_events();
      "replay_wake":         test_replay_wake();
      "reset_first_cycle":   test_reset_first_cycle();
      "reset_one_cycle":     test_reset_one_cycle();
      "gate_flush":          test_gate_flush();
      "pair_race":           test_pair_race();
      "move_reused":         test_move_reused();
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask

endmodule
