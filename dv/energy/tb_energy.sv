// Placement energy test: one trace played in static mode and again in learned mode.
`ifndef BT_TB_SETS_PER_BANK
`define BT_TB_SETS_PER_BANK 64
`endif

// Every task and function is kept out of line, and Verilator reports each one that uses a
// module variable as IMPURE. They run only from initial and clocked processes, so the warning
// is waived here.
// verilator lint_off IMPURE
module tb_energy;

  import bt_pkg::*;
  import bt_ref_pkg::*;
  import bt_ref_place_pkg::*;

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
  bt_tb_watchdog #(.MAX_CYCLES(4_000_000)) u_watchdog (.clk(clk));

  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // REGISTERS AND TARGETS
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_PRED_INDEX = 12'h0A0;
  localparam logic [11:0] REG_PRED_DATA = 12'h0A4;
  localparam logic [11:0] REG_PERF = 12'h0C0;
  localparam logic [11:0] REG_EVENT = 12'h100;
  localparam int EVENT_COUNTERS = 16;
  localparam int EVENT_MISSES = 4;
  localparam int EVENT_ENERGY = 15;

  localparam real SAVING_TARGET = 0.15;
  localparam real MISS_RATE_MARGIN = 0.01;

  localparam int QUEUE_DEPTH = 4;  // commands waiting per core
  localparam int SETTLE_CYCLES = 2000;  // write-backs, memory writes and predictor updates drain
  localparam int PRED_SETTLE_CYCLES = 16;
  localparam int PRED_SAMPLES = 96;
  localparam int PRED_UNTOUCHED_SAMPLES = 4;

  // PREDICTOR MONITOR
  // The model is fed with the events the predictor accepts on the bank-to-predictor interfaces
  // inside bt_l2, in bank order within a cycle.
  logic         [NUM_BANKS-1:0] monitor_valid;
  logic         [NUM_BANKS-1:0] monitor_ready;
  place_event_t                 monitor_event [NUM_BANKS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_monitor
    assign monitor_valid[b] = u_dut.place_if[b].event_valid;
    assign monitor_ready[b] = u_dut.place_if[b].event_ready;
    assign monitor_event[b] = u_dut.place_if[b].event_data;
  end

  bt_ref_place model;
  place_cfg_t  model_cfg;

  initial begin
    model = new();
    model_cfg = default_cfg();
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      model.reset();
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (monitor_valid[b] && monitor_ready[b]) model.apply(monitor_event[b], model_cfg);
      end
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
      if (waited > 8 * 1024 + 4000) fail("l2_ready did not rise after reset");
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

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    /*verilator no_inline_task*/
    bit error;
    u_apb.read(addr, data, error);
    bt_tb_pkg::check(!error, $sformatf("APB read of %h answered with pslverr", addr));
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    /*verilator no_inline_task*/
    bit error;
    u_apb.write(addr, data, 4'hF, error);
    bt_tb_pkg::check(!error, $sformatf("APB write of %h answered with pslverr", addr));
  endtask

  // TRACE
  typedef struct {
    bit                store;
    logic [ADDR_W-1:0] addr;
    logic [PC_W-1:0]   pc;
  } access_t;

  access_t trace_q[NUM_CORES][$];

  // Every line that is not a comment must parse, else the test fails.
  task automatic load_trace(input string path);
    /*verilator no_inline_task*/
    int fd;
    int number;
    string text;
    int core;
    string op;
    logic [63:0] addr;
    logic [31:0] pc;
    access_t access;
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open trace %s", path));
    number = 0;
    while ($fgets(
        text, fd
    ) != 0) begin
      number++;
      if (text.len() == 0 || text[0] == "#" || text[0] == "\n") continue;
      if ($sscanf(
              text, "%d %s %h %h", core, op, addr, pc
          ) != 4 || core < 0 || core >= NUM_CORES || !(op == "L" || op == "S") ||
              addr >= (64'd1 << ADDR_W) || pc >= (32'd1 << PC_W)) begin
        fail($sformatf("%s:%0d: cannot parse '%s'", path, number, text));
      end
      access.store = (op == "S");
      access.addr = ADDR_W'(addr);
      access.pc = PC_W'(pc);
      trace_q[core].push_back(access);
    end
    $fclose(fd);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (trace_q[c].size() == 0) fail($sformatf("%s: no accesses for core %0d", path, c));
    end
  endtask

  function automatic cmd_t command_of(input access_t access);
    /*verilator no_inline_task*/
    cmd_t cmd;
    cmd = empty_cmd();
    cmd.kind = access.store ? CMD_STORE : CMD_LOAD;
    cmd.addr = {access.addr[ADDR_W-1:OFFSET_W], OFFSET_W'(0)};
    cmd.word = int'(access.addr[OFFSET_W-1:3]);
    cmd.data = {$urandom, $urandom};
    cmd.pc = access.pc;
    return cmd;
  endfunction

  task automatic play();
    /*verilator no_inline_task*/
    int next [NUM_CORES];
    bit busy;
    foreach (next[c]) next[c] = 0;
    do begin
      busy = 0;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (next[c] < trace_q[c].size()) begin
          busy = 1;
          if (cmd_q[c].size() < QUEUE_DEPTH) begin
            void'(push_cmd(c, command_of(trace_q[c][next[c]])));
            next[c]++;
          end
        end
      end
      tick();
    end while (busy);
    wait_idle();
  endtask

  // PREDICTOR ENTRIES
  // A sample of the entries the model trained, and a few it never touched, read through PRED_DATA.
  task automatic check_pred_data(input string mode);
    /*verilator no_inline_task*/
    int trained[$];
    int untouched[$];
    int picks[$];
    int step;
    int mismatches;
    foreach (model.touched[i]) begin
      if (model.touched[i]) trained.push_back(i);
      else untouched.push_back(i);
    end
    step = (trained.size() > PRED_SAMPLES) ? trained.size() / PRED_SAMPLES : 1;
    for (int k = 0; k < trained.size(); k += step) picks.push_back(trained[k]);
    for (int k = 0; k < PRED_UNTOUCHED_SAMPLES && untouched.size() > 0; k++) begin
      picks.push_back(untouched[k*untouched.size()/PRED_UNTOUCHED_SAMPLES]);
    end

    mismatches = 0;
    foreach (picks[k]) begin
      logic [2:0][31:0] seen;
      string diff;
      apb_write(REG_PRED_INDEX, 32'(picks[k]));
      tick(PRED_SETTLE_CYCLES);
      for (int w = 0; w < 3; w++) apb_read(REG_PRED_DATA + 12'(4 * w), seen[w]);
      diff = pred_data_diff(seen, model.pred_data(picks[k]));
      if (diff != "") begin
        mismatches++;
        if (mismatches <= 5) begin
          bt_tb_pkg::check(0, $sformatf(
                           "%s %s: PRED_DATA of entry %0d differs from the model (seen/expected):%s",
                           test_name,
                           mode,
                           picks[k],
                           diff
                           ));
        end
      end
    end
    bt_tb_pkg::check(
        mismatches == 0, $sformatf(
        "%s %s: %0d of %0d entries differ in PRED_DATA", test_name, mode, mismatches, picks.size()
        ));
    $display("%s %s: %0d predictor events, %0d entries touched, %0d read back, %0d differ",
             test_name, mode, model.applied, trained.size(), picks.size(), mismatches);
  endtask

  // ARRAY COUNTS
  `include "tb_array_energy.svh"

  // ONE RUN
  // Every figure is the difference between two quiet points: after initialization and after the
  // trace has drained. The energy judged is the one from the array and memory counts.
  typedef struct {
    longint unsigned counters[EVENT_COUNTERS];
    access_counts_t  accesses;
    real             energy;
    real             miss_rate;
    longint          cycles;
  } run_t;

  task automatic read_counters(output longint unsigned counters[EVENT_COUNTERS]);
    /*verilator no_inline_task*/
    logic [31:0] low, high;
    for (int n = 0; n < EVENT_COUNTERS; n++) begin
      apb_read(REG_EVENT + 12'(8 * n), low);
      apb_read(REG_EVENT + 12'(8 * n + 4), high);
      counters[n] = {high, low};
    end
  endtask

  // Counter 15 must rise by exactly the weighted array and memory accesses, and counters 6, 9
  // and 14 by the accesses they count.
  task automatic check_counts(input string mode, input run_t result);
    /*verilator no_inline_task*/
    longint weighted;
    weighted = array_energy(result.accesses, ARRAY_DEFAULT_WEIGHT);
    $display("%s %s: array counts%s", test_name, mode, array_text(result.accesses));
    $display("%s %s: counter 15 rose by %0d, the weighted array and memory accesses are %0d",
             test_name, mode, result.counters[EVENT_ENERGY], weighted);
    bt_tb_pkg::check(longint'(result.counters[EVENT_ENERGY]) == weighted, $sformatf(
                     "%s %s: counter 15 rose by %0d, the weighted accesses of the arrays and of memory are %0d",
                     test_name,
                     mode,
                     result.counters[EVENT_ENERGY],
                     weighted
                     ));
    bt_tb_pkg::check(
        longint'(result.counters[14]) ==
            result.accesses[ACCESS_TAG_RD] + result.accesses[ACCESS_TAG_WR],
        $sformatf(
        "%s %s: counter 14 rose by %0d, the tag arrays saw %0d read and %0d write cycles",
        test_name,
        mode,
        result.counters[14],
        result.accesses[ACCESS_TAG_RD],
        result.accesses[ACCESS_TAG_WR]
    ));
    bt_tb_pkg::check(longint'(result.counters[9]) == result.accesses[ACCESS_MRAM_WR], $sformatf(
                     "%s %s: counter 9 rose by %0d, the MRAM sub-arrays finished %0d line writes",
                     test_name,
                     mode,
                     result.counters[9],
                     result.accesses[ACCESS_MRAM_WR]
                     ));
    bt_tb_pkg::check(longint'(result.counters[6]) == result.accesses[ACCESS_MEM_WR], $sformatf(
                     "%s %s: counter 6 rose by %0d, memory took %0d line writes",
                     test_name,
                     mode,
                     result.counters[6],
                     result.accesses[ACCESS_MEM_WR]
                     ));
  endtask

  task automatic run_mode(input bit learned, input int seed, output run_t result);
    /*verilator no_inline_task*/
    string mode;
    longint start;
    logic [31:0] place_stalls;
    bit perf_error;
    longint unsigned counters_before[EVENT_COUNTERS], counters_after[EVENT_COUNTERS];
    access_counts_t accesses_before, accesses_after;
    longint unsigned demand;
    mode = learned ? "learned" : "static";
    apply_reset();
    wait_ready();
    void'($urandom(seed));
    apb_write(REG_CTRL, learned ? 32'h1 : 32'h0);
    wait_arrays_quiet(100);
    read_counters(counters_before);
    array_counts(accesses_before);
    start = cycle;
    play();
    tick(SETTLE_CYCLES);
    wait_arrays_quiet();
    read_counters(counters_after);
    array_counts(accesses_after);
    result.cycles = cycle - start;
    for (int n = 0; n < EVENT_COUNTERS; n++) begin
      result.counters[n] = counters_after[n] - counters_before[n];
    end
    array_delta(accesses_before, accesses_after, result.accesses);
    demand = 0;
    for (int n = 0; n <= EVENT_MISSES; n++) demand += result.counters[n];
    bt_tb_pkg::check(demand > 0, $sformatf("%s: no demand access counted", test_name));
    result.energy = real'(array_energy(result.accesses, ARRAY_DEFAULT_WEIGHT));
    result.miss_rate = (demand == 0) ? 1.0 : real'(result.counters[EVENT_MISSES]) / real'(demand);
    // PERF[1] is read for information only
    u_apb.read(REG_PERF + 12'h4, place_stalls, perf_error);
    $display("%s %s: %0d cycles, energy from the arrays %0.0f pJ, counter 15 %0d pJ, miss rate %0.2f%%",
             test_name, mode, result.cycles, result.energy, result.counters[EVENT_ENERGY],
             100.0 * result.miss_rate);
    check_counts(mode, result);
    $display(
        "%s %s: hits %0d %0d %0d %0d misses %0d write-backs %0d memory writes %0d MRAM writes %0d bypasses %0d tag accesses %0d predictor stalls %s",
        test_name, mode, result.counters[0], result.counters[1], result.counters[2],
        result.counters[3], result.counters[4], result.counters[5], result.counters[6],
        result.counters[9], result.counters[11], result.counters[14],
        perf_error ? "not readable" : $sformatf("%0d", place_stalls));
    check_pred_data(mode);
  endtask

  // TEST
  initial begin
    string trace_name;
    int seed;
    run_t static_run, learned_run;
    real saving;
    if (!$value$plusargs("TRACE=%s", trace_name)) $fatal(1, "no +TRACE=<name> given");
    if (!$value$plusargs("SEED=%d", seed) && !$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    test_name = {"energy_", trace_name};
    sets_per_bank = SETS_PER_BANK;
    $display("%s: SETS_PER_BANK %0d seed %0d", test_name, SETS_PER_BANK, seed);
    load_trace({"dv/tests/cases/traces/", trace_name, ".trace"});

    run_mode(0, seed, static_run);
    run_mode(1, seed, learned_run);

    saving = 1.0 - learned_run.energy / static_run.energy;
    $display("ENERGY %s: static %0.0f pJ, learned %0.0f pJ from the arrays, saving %0.1f%% (target %0.0f%%)",
             test_name, static_run.energy, learned_run.energy, 100.0 * saving,
             100.0 * SAVING_TARGET);
    $display("%s: counter 15 saving %0.1f%% (static %0d pJ, learned %0d pJ), for information",
             test_name,
             100.0 * (1.0 - real'(learned_run.counters[EVENT_ENERGY]) /
                      real'(static_run.counters[EVENT_ENERGY])),
             static_run.counters[EVENT_ENERGY], learned_run.counters[EVENT_ENERGY]);
    $display("%s: miss rate static %0.2f%%, learned %0.2f%% (at most %0.2f%%)", test_name,
             100.0 * static_run.miss_rate, 100.0 * learned_run.miss_rate,
             100.0 * (static_run.miss_rate + MISS_RATE_MARGIN));
    bt_tb_pkg::check(saving >= SAVING_TARGET, $sformatf(
                     "%s: learned placement saves %0.1f%% of the energy, the target is %0.0f%%",
                     test_name,
                     100.0 * saving,
                     100.0 * SAVING_TARGET
                     ));
    bt_tb_pkg::check(learned_run.miss_rate <= static_run.miss_rate + MISS_RATE_MARGIN, $sformatf(
                     "%s: learned miss rate %0.2f%% is more than one point above static %0.2f%%",
                     test_name,
                     100.0 * learned_run.miss_rate,
                     100.0 * static_run.miss_rate
                     ));
    bt_tb_pkg::report(test_name);
    $finish;
  end

endmodule
