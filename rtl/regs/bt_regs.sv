// APB4 register block with the event counters and the interrupt.
module bt_regs
  import bt_pkg::*;
#(
    parameter int SETS_PER_BANK = DEFAULT_SETS_PER_BANK
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    // STATUS AND EVENTS
    input logic                                    l2_ready,
    input logic                                    l2_restored,
    input logic                                    maint_busy,
    input logic                                    maint_done,
    input logic                                    pwr_busy,
    input logic                                    restore_error,
    input logic         [NUM_BANKS*SRAM_PAIRS-1:0] pair_status,
    input logic                                    axi_write_error,
    input bank_events_t [           NUM_BANKS-1:0] bank_events,
    input logic         [           NUM_CORES-1:0] prefetch_issued,
    input logic         [           NUM_CORES-1:0] prefetch_dropped,

    // ERROR REPORTS
    input err_report_t [NUM_BANKS-1:0]      err_report,
    input logic        [NUM_BANKS-1:0][1:0] err_lost,    // reports a bank dropped

    // PREDICTOR READ
    input logic [2:0][31:0] pred_data,

    // CONTROLS
    output bank_cfg_t  cfg,
    output place_cfg_t place_cfg,
    output pwr_cfg_t   pwr_cfg,
    output logic       prefetch_en,
    output maint_cmd_t maint_cmd,
    output logic       irq
);

  localparam int Counters = 16;
  localparam int PerfCounters = 4;
  localparam int IntBits = 7;

  // WORD OFFSETS
  localparam logic [9:0] AddrId = 10'h000;
  localparam logic [9:0] AddrConfig = 10'h001;
  localparam logic [9:0] AddrCtrl = 10'h002;
  localparam logic [9:0] AddrStatus = 10'h003;
  localparam logic [9:0] AddrWqThreshold = 10'h004;
  localparam logic [9:0] AddrRetryLimit = 10'h005;
  localparam logic [9:0] AddrWindow = 10'h006;
  localparam logic [9:0] AddrMigrateThreshold = 10'h007;
  localparam logic [9:0] AddrGateIdle = 10'h008;
  localparam logic [9:0] AddrScrubInterval = 10'h009;
  localparam logic [9:0] AddrInc = 10'h00A;
  localparam logic [9:0] AddrEnergy = 10'h00C;  // eight words
  localparam logic [9:0] AddrWayMask = 10'h014;  // four words
  localparam logic [9:0] AddrMaintCmd = 10'h018;
  localparam logic [9:0] AddrMaintAddrLo = 10'h019;
  localparam logic [9:0] AddrMaintAddrHi = 10'h01A;
  localparam logic [9:0] AddrPairGate = 10'h01C;
  localparam logic [9:0] AddrPairStatus = 10'h01D;
  localparam logic [9:0] AddrIntStatus = 10'h020;
  localparam logic [9:0] AddrIntEnable = 10'h021;
  localparam logic [9:0] AddrErrAddrLo = 10'h024;
  localparam logic [9:0] AddrErrAddrHi = 10'h025;
  localparam logic [9:0] AddrErrInfo = 10'h026;
  localparam logic [9:0] AddrErrCount = 10'h027;
  localparam logic [9:0] AddrPredIndex = 10'h028;
  localparam logic [9:0] AddrPredData = 10'h029;  // three words
  localparam logic [9:0] AddrPerf = 10'h030;  // four words
  localparam logic [9:0] AddrEvent = 10'h040;  // 32 words

  // RESET VALUES AND WRITABLE BITS
  localparam logic [31:0] IdValue = 32'h4254_4C32;
  localparam logic [31:0] ConfigValue = SETS_PER_BANK | (NUM_BANKS << 16) | (NUM_WAYS << 20);
  localparam logic [31:0] CtrlMask = 32'h0000_000F;
  localparam logic [31:0] WqThresholdReset = 32'd12;
  localparam logic [31:0] WqThresholdMask = 32'h0000_001F;
  localparam logic [31:0] RetryLimitReset = 32'd3;
  localparam logic [31:0] RetryLimitMask = 32'h0000_0007;
  localparam logic [31:0] WindowReset = 32'd20;
  localparam logic [31:0] WindowMask = 32'h0000_00FF;
  localparam logic [31:0] MigrateThresholdReset = 32'd3;
  localparam logic [31:0] MigrateThresholdMask = 32'h0000_0003;
  localparam logic [31:0] GateIdleReset = 32'd64;
  localparam logic [31:0] HalfMask = 32'h0000_FFFF;
  localparam logic [31:0] ScrubIntervalReset = 32'h0001_0000;
  localparam logic [31:0] IncReset = 32'h0003_0201;
  localparam logic [31:0] IncMask = 32'h00FF_FFFF;
  localparam logic [7:0][31:0] EnergyReset = {
    32'd2000, 32'd2000, 32'd10, 32'd10, 32'd690, 32'd80, 32'd180, 32'd180
  };
  localparam logic [31:0] WayMaskReset = 32'h0FFF_000F;
  localparam logic [31:0] MaintCmdMask = 32'h0000_000F;
  localparam logic [31:0] MaintAddrHiMask = 32'h0000_03FF;
  localparam logic [31:0] PairMask = 32'h0000_00FF;
  localparam logic [31:0] IntMask = 32'h0000_007F;
  localparam logic [31:0] PredIndexMask = 32'h0000_03FF;

  // interrupt bits
  localparam int IntEccCorrected = 0;
  localparam int IntEccUncorrectable = 1;
  localparam int IntEccFatal = 2;
  localparam int IntAxiWriteError = 3;
  localparam int IntRestoreError = 4;
  localparam int IntMaintDone = 5;
  localparam int IntCounterOverflow = 6;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strobe, input logic [31:0] mask);
    logic [31:0] bytes;
    for (int lane = 0; lane < 4; lane++) bytes[8*lane+:8] = {8{strobe[lane]}};
    return ((old & ~bytes) | (data & bytes)) & mask;
  endfunction

  // APB PHASES
  // The read word and the error flag are registered in the setup phase, since paddr is
  // already stable then, and returned in the access phase.
  logic        setup;
  logic        access;
  logic        write;
  logic [ 9:0] word;
  logic        mapped;
  logic        aligned;
  logic        read_only;
  logic [31:0] read_value;
  logic [31:0] prdata_q;
  logic        pslverr_q;

  assign setup = psel && !penable;
  assign access = psel && penable && pready;
  assign word = paddr[11:2];
  assign aligned = paddr[1:0] == 2'b00;
  assign write = access && pwrite && !pslverr_q;
  assign pready = l2_ready;

  // STORAGE
  logic [31:0] ctrl_q;
  logic [31:0] wq_threshold_q;
  logic [31:0] retry_limit_q;
  logic [31:0] window_q;
  logic [31:0] migrate_threshold_q;
  logic [31:0] gate_idle_q;
  logic [31:0] scrub_interval_q;
  logic [31:0] inc_q;
  logic [7:0][31:0] energy_q;
  logic [NUM_CORES-1:0][31:0] way_mask_q;
  logic [31:0] maint_cmd_q;
  logic [31:0] maint_addr_lo_q;
  logic [31:0] maint_addr_hi_q;
  logic [31:0] pair_gate_q;
  logic [31:0] int_status_q;
  logic [31:0] int_enable_q;
  logic [31:0] pred_index_q;
  logic [7:0][ENERGY_WEIGHT_W-1:0] energy_weight;
  logic [31:0] maint_cmd_written;

  assign maint_cmd_written = merge(maint_cmd_q, pwdata, pstrb, MaintCmdMask);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_q              <= '0;
      wq_threshold_q      <= WqThresholdReset;
      retry_limit_q       <= RetryLimitReset;
      window_q            <= WindowReset;
      migrate_threshold_q <= MigrateThresholdReset;
      gate_idle_q         <= GateIdleReset;
      scrub_interval_q    <= ScrubIntervalReset;
      inc_q               <= IncReset;
      energy_q            <= EnergyReset;
      maint_cmd_q         <= '0;
      maint_addr_lo_q     <= '0;
      maint_addr_hi_q     <= '0;
      pair_gate_q         <= '0;
      int_enable_q        <= '0;
      pred_index_q        <= '0;
      for (int core = 0; core < NUM_CORES; core++) begin
        way_mask_q[core] <= WayMaskReset;
      end
    end else begin
      if (write) begin
        case (word)
          AddrCtrl: ctrl_q <= merge(ctrl_q, pwdata, pstrb, CtrlMask);
          AddrWqThreshold: wq_threshold_q <= merge(wq_threshold_q, pwdata, pstrb, WqThresholdMask);
          AddrRetryLimit: retry_limit_q <= merge(retry_limit_q, pwdata, pstrb, RetryLimitMask);
          AddrWindow: window_q <= merge(window_q, pwdata, pstrb, WindowMask);
          AddrMigrateThreshold:
          migrate_threshold_q <= merge(migrate_threshold_q, pwdata, pstrb, MigrateThresholdMask);
          AddrGateIdle: gate_idle_q <= merge(gate_idle_q, pwdata, pstrb, HalfMask);
          AddrScrubInterval: scrub_interval_q <= merge(scrub_interval_q, pwdata, pstrb, '1);
          AddrInc: inc_q <= merge(inc_q, pwdata, pstrb, IncMask);
          AddrMaintCmd: if (!maint_busy) maint_cmd_q <= maint_cmd_written;
          AddrMaintAddrLo: maint_addr_lo_q <= merge(maint_addr_lo_q, pwdata, pstrb, '1);
          AddrMaintAddrHi:
          maint_addr_hi_q <= merge(maint_addr_hi_q, pwdata, pstrb, MaintAddrHiMask);
          AddrPairGate: pair_gate_q <= merge(pair_gate_q, pwdata, pstrb, PairMask);
          AddrIntEnable: int_enable_q <= merge(int_enable_q, pwdata, pstrb, IntMask);
          AddrPredIndex: pred_index_q <= merge(pred_index_q, pwdata, pstrb, PredIndexMask);
          default: ;
        endcase
        for (int index = 0; index < 8; index++) begin
          if (int'(word) == int'(AddrEnergy) + index) begin
            energy_q[index] <= merge(energy_q[index], pwdata, pstrb, HalfMask);
          end
        end
        for (int core = 0; core < NUM_CORES; core++) begin
          if (int'(word) == int'(AddrWayMask) + core) begin
            way_mask_q[core] <= merge(way_mask_q[core], pwdata, pstrb, WayMaskReset);
          end
        end
      end
    end
  end

  // ERROR LOG
  // The lowest bank with a report takes the log when it is empty, and every other report of
  // the cycle is counted. Reports a bank dropped on its full queue are counted and set the lost
  // bit. Reports at the edge of a clear go into the cleared log.
  localparam int CountW = 16;
  localparam int ReportsW = $clog2(4 * NUM_BANKS + 1);  // reports and drops of one cycle

  logic                       err_logged_q;
  err_report_t                err_first_q;
  logic        [  BANK_W-1:0] err_bank_q;
  logic        [  CountW-1:0] err_count_q;
  logic                       err_overflow_q;
  logic                       err_lost_q;
  logic                       err_clear;
  logic                       err_logged;
  logic        [  CountW-1:0] err_count;
  logic                       err_any;
  logic        [  BANK_W-1:0] err_first_bank;
  logic        [ReportsW-1:0] err_reports;
  logic        [ReportsW-1:0] err_dropped;
  logic        [ReportsW-1:0] err_extra;
  logic        [    CountW:0] err_sum;

  assign err_clear  = write && word == AddrErrCount;
  assign err_logged = err_logged_q && !err_clear;
  assign err_count  = err_clear ? '0 : err_count_q;

  always_comb begin
    err_any = 1'b0;
    err_first_bank = '0;
    err_reports = '0;
    err_dropped = '0;
    for (int bank = NUM_BANKS - 1; bank >= 0; bank--) begin
      if (err_report[bank].valid) begin
        err_any = 1'b1;
        err_first_bank = BANK_W'(bank);
        err_reports = err_reports + ReportsW'(1);
      end
      err_dropped = err_dropped + ReportsW'(err_lost[bank]);
    end
    err_extra = (err_logged || !err_any ? err_reports : err_reports - ReportsW'(1)) + err_dropped;
    err_sum   = {1'b0, err_count} + (CountW + 1)'(err_extra);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_logged_q   <= 1'b0;
      err_first_q    <= '0;
      err_bank_q     <= '0;
      err_count_q    <= '0;
      err_overflow_q <= 1'b0;
      err_lost_q     <= 1'b0;
    end else begin
      if (!err_logged && err_any) begin
        err_logged_q <= 1'b1;
        err_first_q  <= err_report[err_first_bank];
        err_bank_q   <= err_first_bank;
      end else if (err_clear) begin
        err_logged_q <= 1'b0;
        err_first_q  <= '0;
        err_bank_q   <= '0;
      end
      err_count_q    <= err_sum[CountW] ? '1 : err_sum[CountW-1:0];
      err_overflow_q <= (err_overflow_q && !err_clear) || err_sum[CountW];
      err_lost_q     <= (err_lost_q && !err_clear) || err_dropped != '0;
    end
  end

  // EVENT COUNTERS
  logic [    Counters-1:0][63:0] counter_value;
  logic [PerfCounters-1:0][31:0] perf_value;
  logic                          counter_overflow;
  logic                          counter_space;
  logic                          counter_write;
  logic                          perf_write;

  assign counter_space = word[9:5] == AddrEvent[9:5];
  assign counter_write = write && counter_space;
  assign perf_write = write && word[9:2] == AddrPerf[9:2];

  bt_regs_counters #(
      .COUNTERS     (Counters),
      .PERF_COUNTERS(PerfCounters)
  ) u_counters (
      .clk             (clk),
      .rst_n           (rst_n),
      .events          (bank_events),
      .prefetch_issued (prefetch_issued),
      .prefetch_dropped(prefetch_dropped),
      .energy_weight   (energy_weight),
      .write_lo        (counter_write && !word[0]),
      .write_hi        (counter_write && word[0]),
      .write_perf      (perf_write),
      .write_index     (word[4:1]),
      .perf_index      (word[1:0]),
      .write_data      (pwdata),
      .write_strobe    (pstrb),
      .value           (counter_value),
      .perf_value      (perf_value),
      .overflow        (counter_overflow)
  );

  // HIGH WORD LATCH
  // A read of EVENT_LO[n] latches bits [63:32] of counter n at the edge that samples bits
  // [31:0]. The next counter access returns the latch if it reads EVENT_HI[n], and every
  // counter access, read or write, ends the latch.
  logic        latch_valid_q;
  logic [ 3:0] latch_index_q;
  logic [31:0] latch_high_q;
  logic        latch_hit;

  assign latch_hit = latch_valid_q && latch_index_q == word[4:1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latch_valid_q <= 1'b0;
    end else if (setup && counter_space && aligned) begin
      latch_valid_q <= !pwrite && !word[0];
    end
  end

  always_ff @(posedge clk) begin
    if (setup && counter_space && aligned && !pwrite && !word[0]) begin
      latch_index_q <= word[4:1];
      latch_high_q  <= counter_value[word[4:1]][63:32];
    end
  end

  function automatic logic [31:0] counter_word(input logic [4:0] index);
    return index[0] ? counter_value[index[4:1]][63:32] : counter_value[index[4:1]][31:0];
  endfunction

  // INTERRUPTS
  logic [IntBits-1:0] int_set;
  logic               any_corrected;
  logic               any_uncorrectable;
  logic               any_fatal;

  // The banks' corrected and uncorrectable data events raise the same bits as their reports.
  always_comb begin
    any_corrected = 1'b0;
    any_uncorrectable = 1'b0;
    any_fatal = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      any_corrected = any_corrected || bank_events[bank].ecc_corrected != '0;
      any_uncorrectable = any_uncorrectable || bank_events[bank].ecc_uncorrectable != '0;
      if (err_report[bank].valid) begin
        any_corrected = any_corrected || err_report[bank].kind == ERR_CORRECTED;
        any_uncorrectable = any_uncorrectable || err_report[bank].kind == ERR_UNCORRECTABLE;
        any_fatal = any_fatal || err_report[bank].kind == ERR_FATAL;
      end
    end
    int_set = '0;
    int_set[IntEccCorrected] = any_corrected;
    int_set[IntEccUncorrectable] = any_uncorrectable;
    int_set[IntEccFatal] = any_fatal;
    int_set[IntAxiWriteError] = axi_write_error;
    int_set[IntRestoreError] = restore_error;
    int_set[IntMaintDone] = maint_done;
    int_set[IntCounterOverflow] = counter_overflow;
  end

  // A new event in the cycle of a clear keeps its bit set.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_status_q <= '0;
    end else begin
      if (write && word == AddrIntStatus) begin
        int_status_q <= (int_status_q & ~merge('0, pwdata, pstrb, IntMask)) | 32'(int_set);
      end else begin
        int_status_q <= int_status_q | 32'(int_set);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(int_status_q & int_enable_q);
    end
  end

  // READ DECODE
  always_comb begin
    read_value = '0;
    mapped = 1'b1;
    read_only = 1'b0;
    case (word)
      AddrId: begin
        read_value = IdValue;
        read_only  = 1'b1;
      end
      AddrConfig: begin
        read_value = ConfigValue;
        read_only  = 1'b1;
      end
      AddrCtrl: read_value = ctrl_q;
      AddrStatus: begin
        read_value = {28'd0, pwr_busy, maint_busy, l2_restored, l2_ready};
        read_only  = 1'b1;
      end
      AddrWqThreshold: read_value = wq_threshold_q;
      AddrRetryLimit: read_value = retry_limit_q;
      AddrWindow: read_value = window_q;
      AddrMigrateThreshold: read_value = migrate_threshold_q;
      AddrGateIdle: read_value = gate_idle_q;
      AddrScrubInterval: read_value = scrub_interval_q;
      AddrInc: read_value = inc_q;
      AddrMaintCmd: read_value = maint_cmd_q | {maint_busy, 31'd0};
      AddrMaintAddrLo: read_value = maint_addr_lo_q;
      AddrMaintAddrHi: read_value = maint_addr_hi_q;
      AddrPairGate: read_value = pair_gate_q;
      AddrPairStatus: begin
        read_value = 32'(pair_status);
        read_only  = 1'b1;
      end
      AddrIntStatus: read_value = int_status_q;
      AddrIntEnable: read_value = int_enable_q;
      AddrErrAddrLo: begin
        read_value = {err_first_q.line[31-OFFSET_W:0], OFFSET_W'(0)};
        read_only  = 1'b1;
      end
      AddrErrAddrHi: begin
        read_value = 32'(err_first_q.line[LINE_ADDR_W-1:32-OFFSET_W]);
        read_only  = 1'b1;
      end
      AddrErrInfo: begin
        read_value = {
          err_first_q.syndrome,
          4'd0,
          err_bank_q,
          err_first_q.way,
          err_first_q.store,
          err_first_q.kind,
          err_logged_q
        };
        read_only = 1'b1;
      end
      AddrErrCount: read_value = {err_overflow_q, err_lost_q, 14'd0, err_count_q};
      AddrPredIndex: read_value = pred_index_q;
      default: begin
        mapped = 1'b0;
        for (int index = 0; index < 8; index++) begin
          if (int'(word) == int'(AddrEnergy) + index) begin
            read_value = energy_q[index];
            mapped = 1'b1;
          end
        end
        for (int core = 0; core < NUM_CORES; core++) begin
          if (int'(word) == int'(AddrWayMask) + core) begin
            read_value = way_mask_q[core];
            mapped = 1'b1;
          end
        end
        for (int index = 0; index < 3; index++) begin
          if (int'(word) == int'(AddrPredData) + index) begin
            read_value = pred_data[index];
            mapped = 1'b1;
            read_only = 1'b1;
          end
        end
        for (int index = 0; index < PerfCounters; index++) begin
          if (int'(word) == int'(AddrPerf) + index) begin
            read_value = perf_value[index];
            mapped = 1'b1;
          end
        end
        if (counter_space) begin
          read_value = word[0] && latch_hit ? latch_high_q : counter_word(word[4:0]);
          mapped = 1'b1;
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else if (setup) begin
      prdata_q  <= mapped && aligned ? read_value : '0;
      pslverr_q <= !mapped || !aligned || (pwrite && read_only);
    end
  end

  assign prdata  = prdata_q;
  assign pslverr = pslverr_q && psel && penable;

  // OUTPUTS
  always_comb begin
    cfg.place_learned = ctrl_q[0];
    cfg.wq_threshold = wq_threshold_q[4:0];
    cfg.retry_limit = retry_limit_q[2:0];
    cfg.migrate_threshold = migrate_threshold_q[1:0];
    cfg.scrub_en = ctrl_q[2];
    cfg.scrub_interval = scrub_interval_q;
    for (int core = 0; core < NUM_CORES; core++) begin
      cfg.sram_way_mask[core] = way_mask_q[core][SRAM_WAYS-1:0];
      cfg.mram_way_mask[core] = way_mask_q[core][16+:MRAM_WAYS];
    end
    for (int index = 0; index < 8; index++) begin
      energy_weight[index] = energy_q[index][ENERGY_WEIGHT_W-1:0];
    end
  end

  always_comb begin
    place_cfg.window      = window_q[7:0];
    place_cfg.inc_ro      = inc_q[7:0];
    place_cfg.inc_wo      = inc_q[15:8];
    place_cfg.inc_rw      = inc_q[23:16];
    place_cfg.e_sram_rd   = energy_weight[0];
    place_cfg.e_sram_wr   = energy_weight[1];
    place_cfg.e_mram_rd   = energy_weight[2];
    place_cfg.e_mram_wr   = energy_weight[3];
    place_cfg.e_tag_rd    = energy_weight[4];
    place_cfg.e_tag_wr    = energy_weight[5];
    place_cfg.e_mem_rd    = energy_weight[6];
    place_cfg.e_mem_wr    = energy_weight[7];
    place_cfg.debug_index = pred_index_q[SIG_INDEX_W-1:0];

    pwr_cfg.clock_gate_en = ctrl_q[3];
    pwr_cfg.gate_idle     = gate_idle_q[15:0];
    pwr_cfg.pair_gate     = pair_gate_q[NUM_BANKS*SRAM_PAIRS-1:0];

    prefetch_en           = ctrl_q[1];

    // A MAINT_CMD write while busy changes nothing.
    maint_cmd.start       = write && word == AddrMaintCmd && !maint_busy && pstrb[3] && pwdata[31];
    maint_cmd.op          = maint_op_e'(maint_cmd_written[2:0]);
    maint_cmd.flush_all   = maint_cmd_written[3];
    maint_cmd.addr        = {maint_addr_hi_q[7:0], maint_addr_lo_q};
    maint_cmd.bank        = maint_addr_hi_q[9:8];
    maint_cmd.set         = maint_addr_lo_q[9:0];
    maint_cmd.way         = maint_addr_lo_q[19:16];
  end

endmodule
