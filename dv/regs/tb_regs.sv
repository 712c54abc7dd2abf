// Unit testbench of the register block: event counters, energy estimate, PERF counters, error
// log, interrupts and the maintenance command.
// The monitor keeps its own copy of every counter and of the error log and updates them in place.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module tb_regs;
  import bt_pkg::*;
  import bt_tb_pkg::*;

  localparam int Counters = 16;
  localparam int PerfCounters = 4;
  localparam int EnergyCounter = 15;
  localparam int CountLag = 2;  // bank event to counter, counters 0 to 14 and PERF
  localparam int EnergyLag = 6;  // bank event to counter 15
  localparam int HistoryDepth = 8;
  localparam int IntEccCorrected = 0;
  localparam int IntEccUncorrectable = 1;
  localparam int IntEccFatal = 2;
  localparam int IntAxiWriteError = 3;
  localparam int IntRestoreError = 4;
  localparam int IntMaintDone = 5;
  localparam int IntCounterOverflow = 6;

  localparam logic [11:0] AddrIntStatus = 12'h080;
  localparam logic [11:0] AddrIntEnable = 12'h084;
  localparam logic [11:0] AddrEnergy = 12'h030;
  localparam logic [11:0] AddrWindow = 12'h018;
  localparam logic [11:0] AddrPerf = 12'h0C0;
  localparam logic [11:0] AddrEvent = 12'h100;
  localparam logic [11:0] AddrStatus = 12'h00C;
  localparam logic [11:0] AddrMaintCmd = 12'h060;
  localparam logic [11:0] AddrMaintAddrLo = 12'h064;
  localparam logic [11:0] AddrMaintAddrHi = 12'h068;
  localparam logic [11:0] AddrErrAddrLo = 12'h090;
  localparam logic [11:0] AddrErrAddrHi = 12'h094;
  localparam logic [11:0] AddrErrInfo = 12'h098;
  localparam logic [11:0] AddrErrCount = 12'h09C;

  typedef logic [63:0] count_t;

  // CLOCK, RESET, DUT
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  logic                              psel;
  logic                              penable;
  logic                              pwrite;
  logic         [         11:0]      paddr;
  logic         [         31:0]      pwdata;
  logic         [          3:0]      pstrb;
  logic         [         31:0]      prdata;
  logic                              pready;
  logic                              pslverr;
  logic                              l2_ready;
  bank_events_t [NUM_BANKS-1:0]      bank_events;
  logic         [NUM_CORES-1:0]      prefetch_issued;
  logic         [NUM_CORES-1:0]      prefetch_dropped;
  logic                              irq;
  bank_cfg_t                         cfg;
  place_cfg_t                        place_cfg;
  pwr_cfg_t                          pwr_cfg;
  logic                              prefetch_en;
  maint_cmd_t                        maint_cmd;
  err_report_t  [NUM_BANKS-1:0]      err_report;
  logic         [NUM_BANKS-1:0][1:0] err_lost;
  logic                              maint_busy;
  logic                              maint_done;
  logic                              restore_error;
  logic                              axi_write_error;

  bt_regs u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .l2_ready        (l2_ready),
      .l2_restored     (1'b0),
      .maint_busy      (maint_busy),
      .maint_done      (maint_done),
      .pwr_busy        (1'b0),
      .restore_error   (restore_error),
      .pair_status     ('0),
      .axi_write_error (axi_write_error),
      .bank_events     (bank_events),
      .prefetch_issued (prefetch_issued),
      .prefetch_dropped(prefetch_dropped),
      .err_report      (err_report),
      .err_lost        (err_lost),
      .pred_data       ('0),
      .cfg             (cfg),
      .place_cfg       (place_cfg),
      .pwr_cfg         (pwr_cfg),
      .prefetch_en     (prefetch_en),
      .maint_cmd       (maint_cmd),
      .irq             (irq)
  );

  bt_tb_watchdog #(.MAX_CYCLES(400_000)) u_watchdog (.clk(clk));

  // REFERENCE MODEL
  // Updated at every rising edge from the inputs the testbench drives, following the register
  // map: a counter write replaces the strobed bytes of the value before the edge, then the
  // increment of the events that reach the counter at that edge is added.
  count_t model_counter[Counters];
  logic [31:0] model_perf[PerfCounters];
  logic [15:0] model_weight[8];
  logic [31:0] model_status;
  logic [31:0] model_enable;
  logic [31:0] model_window;
  logic model_irq;
  bit model_overflow;  // a counter wrapped at the last edge
  bit latch_valid;
  int latch_index;
  logic [31:0] latch_high;
  logic [31:0] expected_read;  // word sampled at the last setup phase
  count_t history_count[HistoryDepth][Counters];
  logic [31:0] history_perf[HistoryDepth][PerfCounters];
  int history_pointer;
  longint cycle;
  longint wraps_seen;
  longint write_with_events;  // counter writes whose edge also added events
  longint window_reads;  // LO reads sampled at the edge after their low word wrapped
  bit low_wrapped[Counters];
  logic [31:0] model_maint_cmd;
  logic [31:0] model_maint_addr_lo;
  logic [31:0] model_maint_addr_hi;
  int starts_seen;
  bit log_valid;
  err_report_t log_first;
  int log_bank;
  int log_count;  // errors after the first, saturating at 0xFFFF
  bit log_overflow;
  bit log_lost;  // a bank dropped a report
  longint reports_seen;
  longint drops_seen;
  longint clears_with_reports;  // ERR_COUNT writes whose edge also had a report

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strobe);
    logic [31:0] result;
    result = old;
    for (int lane = 0; lane < 4; lane++) if (strobe[lane]) result[8*lane+:8] = data[8*lane+:8];
    return result;
  endfunction

  function automatic logic [31:0] model_word(input logic [11:0] addr);
    int index;
    if (addr >= AddrEvent && addr < AddrEvent + 12'h080) begin
      index = (int'(addr) - int'(AddrEvent)) / 8;
      if (addr[2]) begin
        return latch_valid && latch_index == index ? latch_high : model_counter[index][63:32];
      end
      return model_counter[index][31:0];
    end
    if (addr >= AddrPerf && addr < AddrPerf + 12'h010)
      return model_perf[(int'(addr)-int'(AddrPerf))/4];
    if (addr == AddrIntStatus) return model_status;
    if (addr == AddrMaintCmd) return model_maint_cmd | {maint_busy, 31'd0};
    if (addr == AddrMaintAddrLo) return model_maint_addr_lo;
    if (addr == AddrMaintAddrHi) return model_maint_addr_hi;
    if (addr == AddrStatus) return {29'd0, maint_busy, 2'b00} | 32'(l2_ready);
    if (addr == AddrErrAddrLo) return log_valid ? {log_first.line[25:0], 6'd0} : '0;
    if (addr == AddrErrAddrHi) return log_valid ? 32'(log_first.line[33:26]) : '0;
    if (addr == AddrErrInfo) begin
      if (!log_valid) return '0;
      return {
        log_first.syndrome,
        4'd0,
        2'(log_bank),
        log_first.way,
        3'(log_first.store),
        2'(log_first.kind),
        1'b1
      };
    end
    if (addr == AddrErrCount) return {log_overflow, log_lost, 14'd0, 16'(log_count)};
    if (addr == AddrIntEnable) return model_enable;
    if (addr == AddrWindow) return model_window;
    if (addr >= AddrEnergy && addr < AddrEnergy + 12'h020) begin
      return 32'(model_weight[(int'(addr)-int'(AddrEnergy))/4]);
    end
    return 'x;
  endfunction

  initial begin
    cycle = 0;
    wraps_seen = 0;
    reports_seen = 0;
    drops_seen = 0;
    starts_seen = 0;
    clears_with_reports = 0;
    write_with_events = 0;
    window_reads = 0;
  end

  task automatic model_reset();
    foreach (model_counter[n]) model_counter[n] = '0;
    foreach (model_perf[n]) model_perf[n] = '0;
    model_weight = '{16'd180, 16'd180, 16'd80, 16'd690, 16'd10, 16'd10, 16'd2000, 16'd2000};
    model_status = '0;
    model_enable = '0;
    model_window = 32'd20;
    model_maint_cmd = '0;
    model_maint_addr_lo = '0;
    model_maint_addr_hi = '0;
    log_valid = 0;
    log_first = '0;
    log_bank = 0;
    log_count = 0;
    log_overflow = 0;
    log_lost = 0;
    model_irq = 1'b0;
    model_overflow = 0;
    latch_valid = 0;
    latch_index = 0;
    latch_high = '0;
    foreach (low_wrapped[n]) low_wrapped[n] = 0;
    for (int h = 0; h < HistoryDepth; h++) begin
      foreach (history_count[h][n]) history_count[h][n] = '0;
      foreach (history_perf[h][n]) history_perf[h][n] = '0;
    end
    history_pointer = 0;
  endtask

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      model_reset();
    end else begin
      bit                  access;
      bit                  counter_space;
      int                  index;
      logic [        31:0] set_bits;
      logic [Counters-1:0] wrapped;

      // outputs against the model of the previous edge
      check(irq == model_irq, $sformatf("cycle %0d: irq %0d, model %0d", cycle, irq, model_irq));
      for (int n = 0; n < Counters; n++) begin
        if (u_dut.counter_value[n] != model_counter[n]) begin
          check(0, $sformatf(
                "cycle %0d: counter %0d is %h, model %h",
                cycle,
                n,
                u_dut.counter_value[n],
                model_counter[n]
                ));
        end
      end
      for (int n = 0; n < PerfCounters; n++) begin
        if (u_dut.perf_value[n] != model_perf[n]) begin
          check(0, $sformatf(
                "cycle %0d: PERF %0d is %h, model %h", cycle, n, u_dut.perf_value[n], model_perf[n]
                ));
        end
      end

      // setup phase: the read word, then the high-word latch
      counter_space = paddr >= AddrEvent && paddr < AddrEvent + 12'h080 && paddr[1:0] == 2'b00;
      index = (int'(paddr) - int'(AddrEvent)) / 8;
      if (psel && !penable) begin
        if (!pwrite) expected_read = model_word(paddr);
        if (!pwrite && counter_space && !paddr[2] && low_wrapped[index]) window_reads++;
        if (counter_space) begin
          latch_valid = !pwrite && !paddr[2];
          latch_index = index;
          latch_high  = model_counter[index][63:32];
        end
      end

      // events sampled at this edge, with the weights from before it
      history_pointer = (history_pointer + 1) % HistoryDepth;
      foreach (history_count[history_pointer][n]) history_count[history_pointer][n] = '0;
      foreach (history_perf[history_pointer][n]) history_perf[history_pointer][n] = '0;
      set_bits = '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        bank_events_t e;
        e = bank_events[bank];
        history_count[history_pointer][0] += count_t'(e.read_hit_sram);
        history_count[history_pointer][1] += count_t'(e.read_hit_mram);
        history_count[history_pointer][2] += count_t'(e.write_hit_sram);
        history_count[history_pointer][3] += count_t'(e.write_hit_mram);
        history_count[history_pointer][4] += count_t'(e.demand_miss);
        history_count[history_pointer][5] += count_t'(e.write_back);
        history_count[history_pointer][6] += count_t'(e.mem_write);
        history_count[history_pointer][7] += count_t'(e.snoop_sent);
        history_count[history_pointer][8] += count_t'(e.back_invalidation);
        history_count[history_pointer][9] += count_t'(e.mram_writes);
        history_count[history_pointer][10] += count_t'(e.migration);
        history_count[history_pointer][11] += count_t'(e.bypass);
        history_count[history_pointer][12] += count_t'(e.ecc_corrected);
        history_count[history_pointer][13] += count_t'(e.ecc_uncorrectable);
        history_count[history_pointer][14] += count_t'(e.tag_read) + count_t'(e.tag_write);
        history_count[history_pointer][15] +=
            count_t'(e.sram_read) * model_weight[0] +
            count_t'(e.sram_write) * model_weight[1] +
            count_t'(e.mram_reads) * model_weight[2] +
            count_t'(e.mram_writes) * model_weight[3] +
            count_t'(e.tag_read) * model_weight[4] +
            count_t'(e.tag_write) * model_weight[5] +
            count_t'(e.mem_read) * model_weight[6] +
            count_t'(e.mem_write) * model_weight[7];
        history_perf[history_pointer][0] += 32'(e.array_stall);
        history_perf[history_pointer][1] += 32'(e.place_stall);
        set_bits[0] |= e.ecc_corrected != '0;
        set_bits[1] |= e.ecc_uncorrectable != '0;
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (err_report[bank].valid) begin
          set_bits[IntEccCorrected] |= err_report[bank].kind == ERR_CORRECTED;
          set_bits[IntEccUncorrectable] |= err_report[bank].kind == ERR_UNCORRECTABLE;
          set_bits[IntEccFatal] |= err_report[bank].kind == ERR_FATAL;
        end
      end
      set_bits[IntAxiWriteError] = axi_write_error;
      set_bits[IntRestoreError] = restore_error;
      set_bits[IntMaintDone] = maint_done;
      history_perf[history_pointer][2] = 32'($countones(prefetch_issued));
      history_perf[history_pointer][3] = 32'($countones(prefetch_dropped));
      set_bits[IntCounterOverflow] = model_overflow;

      // interrupt state, with irq from the status and enable before this edge
      access = psel && penable && pready && paddr[1:0] == 2'b00;
      model_irq = |(model_status & model_enable);
      if (access && pwrite && paddr == AddrIntStatus) begin
        model_status = (model_status & ~(merge('0, pwdata, pstrb) & 32'h7F)) | set_bits;
      end else begin
        model_status = model_status | set_bits;
      end
      if (access && pwrite && paddr == AddrIntEnable) begin
        model_enable = merge(model_enable, pwdata, pstrb) & 32'h7F;
      end
      if (access && pwrite && paddr == AddrWindow) begin
        model_window = merge(model_window, pwdata, pstrb) & 32'hFF;
      end

      // maintenance command: nothing changes while busy
      begin
        bit start;
        logic [31:0] written;
        start = access && pwrite && paddr == AddrMaintCmd && !maint_busy && pstrb[3] && pwdata[31];
        written = merge(model_maint_cmd, pwdata, pstrb) & 32'hF;
        check(maint_cmd.start == start, $sformatf(
              "cycle %0d: maint_cmd.start %0d, model %0d", cycle, maint_cmd.start, start));
        if (start) begin
          starts_seen++;
          check(maint_cmd.op == maint_op_e'(written[2:0]) && maint_cmd.flush_all == written[3],
                $sformatf(
                "cycle %0d: maint_cmd op %0d flush %0d, model %h",
                cycle,
                maint_cmd.op,
                maint_cmd.flush_all,
                written
                ));
          check(
              maint_cmd.addr == {model_maint_addr_hi[7:0], model_maint_addr_lo} &&
                maint_cmd.bank == model_maint_addr_hi[9:8] &&
                maint_cmd.set == model_maint_addr_lo[9:0] &&
                maint_cmd.way == model_maint_addr_lo[19:16],
              $sformatf("cycle %0d: maint_cmd address fields differ from MAINT_ADDR", cycle));
        end
        if (access && pwrite && paddr == AddrMaintCmd && !maint_busy) model_maint_cmd = written;
        if (access && pwrite && paddr == AddrMaintAddrLo) begin
          model_maint_addr_lo = merge(model_maint_addr_lo, pwdata, pstrb);
        end
        if (access && pwrite && paddr == AddrMaintAddrHi) begin
          model_maint_addr_hi = merge(model_maint_addr_hi, pwdata, pstrb) & 32'h3FF;
        end
      end

      // error log: a clear, then the reports of this edge, lowest bank first
      if (access && pwrite && paddr == AddrErrCount) begin
        log_valid = 0;
        log_count = 0;
        log_overflow = 0;
        log_lost = 0;
        if (err_report != '0 || err_lost != '0) clears_with_reports++;
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (err_report[bank].valid) begin
          reports_seen++;
          if (!log_valid) begin
            log_valid = 1;
            log_first = err_report[bank];
            log_bank  = bank;
          end else if (log_count == 16'hFFFF) begin
            log_overflow = 1;
          end else begin
            log_count++;
          end
        end
      end
      // dropped reports are never logged, only counted
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int drop = 0; drop < int'(err_lost[bank]); drop++) begin
          drops_seen++;
          log_lost = 1;
          if (log_count == 16'hFFFF) log_overflow = 1;
          else log_count++;
        end
      end

      // counters: write, then the increment arriving at this edge
      wrapped = '0;
      for (int n = 0; n < Counters; n++) begin
        logic [64:0] sum;
        count_t increment;
        increment = history_count[(history_pointer + HistoryDepth -
                                   (n == EnergyCounter ? EnergyLag : CountLag)) % HistoryDepth][n];
        if (access && pwrite && counter_space && index == n) begin
          if (paddr[2]) begin
            model_counter[n][63:32] = merge(model_counter[n][63:32], pwdata, pstrb);
          end else begin
            model_counter[n][31:0] = merge(model_counter[n][31:0], pwdata, pstrb);
          end
          if (increment != 0) write_with_events++;
        end
        sum = {1'b0, model_counter[n]} + {1'b0, increment};
        low_wrapped[n] = {1'b0, model_counter[n][31:0]} + {1'b0, increment[31:0]} > 33'hFFFF_FFFF;
        model_counter[n] = sum[63:0];
        wrapped[n] = sum[64];
      end
      model_overflow = wrapped != '0;
      if (model_overflow) wraps_seen++;
      for (int n = 0; n < PerfCounters; n++) begin
        logic [31:0] increment;
        increment = history_perf[(history_pointer+HistoryDepth-CountLag)%HistoryDepth][n];
        if (access && pwrite && paddr == AddrPerf + 12'(4 * n)) begin
          model_perf[n] = merge(model_perf[n], pwdata, pstrb);
        end
        model_perf[n] = model_perf[n] + increment;
      end

      // weights apply to events sampled after the write
      for (int w = 0; w < 8; w++) begin
        if (access && pwrite && paddr == AddrEnergy + 12'(4 * w)) begin
          model_weight[w] = 16'(merge(32'(model_weight[w]), pwdata, pstrb));
        end
      end
    end
  end

  // DRIVERS
  // APB signals change one time unit after the rising edge.
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic ticks(input int count);
    repeat (count) tick();
  endtask

  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] read_data,
                            output bit error);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strobe : 4'b0000;
    tick();
    penable = 1'b1;
    while (!pready) tick();
    tick();
    read_data = prdata_sampled;
    error = pslverr_sampled;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  // prdata and pslverr as seen at the edge that ends the access phase
  logic [31:0] prdata_sampled;
  logic        pslverr_sampled;

  always @(posedge clk) begin
    prdata_sampled  <= prdata;
    pslverr_sampled <= pslverr;
  end

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    bit error;
    apb_access(1'b0, addr, '0, '0, data, error);
    check(!error, $sformatf("pslverr on a read of %h", addr));
    check(data === expected_read, $sformatf("read of %h: %h, model %h", addr, data, expected_read));
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strobe);
    bit error;
    logic [31:0] unused;
    apb_access(1'b1, addr, data, strobe, unused, error);
    check(!error, $sformatf("pslverr on a write of %h", addr));
  endtask

  function automatic logic [11:0] event_lo(input int n);
    return AddrEvent + 12'(8 * n);
  endfunction

  function automatic logic [11:0] event_hi(input int n);
    return AddrEvent + 12'(8 * n + 4);
  endfunction

  // EVENT GENERATOR
  // Each field pulses with the given percentage, and mram_writes takes 0 to 4. Events change
  // at the falling edge, so a test turns them on for an exact number of cycles.
  int event_percent;
  bit events_on;
  bit stress_counter9;

  function automatic bit chance();
    return int'($urandom % 100) < event_percent;
  endfunction

  always @(negedge clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_events_t e;
      e = '0;
      if (events_on) begin
        e.read_hit_sram = chance();
        e.read_hit_mram = chance();
        e.write_hit_sram = chance();
        e.write_hit_mram = chance();
        e.demand_miss = chance();
        e.write_back = chance();
        e.mem_write = chance();
        e.snoop_sent = chance();
        e.back_invalidation = chance();
        e.mram_writes = stress_counter9 ? 3'd4 : chance() ? 3'($urandom_range(4, 1)) : 3'd0;
        e.migration = chance();
        e.bypass = chance();
        e.ecc_corrected = chance() ? 2'($urandom_range(3, 1)) : 2'd0;
        e.ecc_uncorrectable = chance() ? 2'($urandom_range(3, 1)) : 2'd0;
        e.tag_read = chance();
        e.tag_write = chance();
        e.sram_read = chance();
        e.sram_write = chance();
        e.mram_reads = stress_counter9 ? 3'd4 : chance() ? 3'($urandom_range(4, 1)) : 3'd0;
        e.mem_read = chance();
        e.array_stall = chance();
        e.place_stall = chance();
      end
      bank_events[bank] = e;
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      prefetch_issued[core]  = events_on && chance();
      prefetch_dropped[core] = events_on && chance();
    end
  end

  // ERROR REPORTS AND INTERRUPT SOURCES
  // Reports come from a bank with report_percent each cycle, with random fields, or from the
  // forced pattern. The single-bit sources pulse from their own forced bits.
  int report_percent;
  bit reports_on;
  int lost_percent;
  logic [NUM_BANKS-1:0] force_banks;
  logic [NUM_BANKS-1:0][1:0] force_lost;
  err_type_e force_kind;
  bit force_axi_write_error;
  bit force_restore_error;
  bit force_maint_done;

  function automatic err_report_t random_report();
    err_report_t report;
    logic [95:0] bits;
    bits = {$urandom, $urandom, $urandom};
    report = err_report_t'(bits[$bits(err_report_t)-1:0]);
    report.valid = 1'b1;
    report.kind = err_type_e'($urandom % 3);
    report.store = err_store_e'($urandom % 5);
    return report;
  endfunction

  always @(negedge clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      err_lost[bank] = force_lost[bank];
      if (reports_on && int'($urandom % 100) < lost_percent) err_lost[bank] = 2'(1 + $urandom % 3);
      err_report[bank] = '0;
      if (force_banks[bank]) begin
        err_report[bank] = random_report();
        err_report[bank].kind = force_kind;
      end else if (reports_on && int'($urandom % 100) < report_percent) begin
        err_report[bank] = random_report();
      end
    end
    axi_write_error = force_axi_write_error;
    restore_error = force_restore_error;
    maint_done = force_maint_done;
  end

  // one cycle of reports from the given banks, aligned to the falling edges
  task automatic report_once(input logic [NUM_BANKS-1:0] banks, input err_type_e kind);
    @(posedge clk);
    force_banks = banks;
    force_kind  = kind;
    @(posedge clk);
    #1;
    force_banks = '0;
    ticks(2);
  endtask

  task automatic quiet();
    events_on = 0;
    stress_counter9 = 0;
    ticks(EnergyLag + 2);
  endtask

  // TESTS
  task automatic test_reset_values();
    logic [31:0] data;
    for (int n = 0; n < Counters; n++) begin
      apb_read(event_lo(n), data);
      apb_read(event_hi(n), data);
      check(data == 0, $sformatf("counter %0d not zero after reset", n));
    end
    for (int n = 0; n < PerfCounters; n++) apb_read(AddrPerf + 12'(4 * n), data);
  endtask

  // Random events with random reads, counter writes with random strobes, PERF writes and
  // weight changes. Every read and every cycle's counter values are checked.
  task automatic test_random(input int accesses, input int percent);
    logic [31:0] data;
    longint writes_before;
    writes_before = write_with_events;
    event_percent = percent;
    events_on = 1;
    for (int i = 0; i < accesses; i++) begin
      int n;
      int pick;
      n = int'($urandom % Counters);
      pick = int'($urandom % 100);
      if (pick < 35) begin
        apb_read(event_lo(n), data);
        if ($urandom % 4 != 0) apb_read(event_hi(n), data);
      end else if (pick < 45) begin
        apb_read(event_hi(n), data);
      end else if (pick < 60) begin
        apb_write($urandom % 2 == 0 ? event_lo(n) : event_hi(n), $urandom, 4'($urandom));
      end else if (pick < 70) begin
        apb_write(event_lo(n), $urandom, 4'hF);
      end else if (pick < 80) begin
        apb_read(AddrPerf + 12'(4 * (n % PerfCounters)), data);
      end else if (pick < 87) begin
        apb_write(AddrPerf + 12'(4 * (n % PerfCounters)), $urandom, 4'($urandom));
      end else if (pick < 92) begin
        apb_write(AddrEnergy + 12'(4 * (n % 8)), $urandom, 4'($urandom));
      end else begin
        apb_read(AddrWindow, data);
      end
      if ($urandom % 3 == 0) ticks(int'($urandom % 5));
    end
    quiet();
    check(write_with_events > writes_before, "no counter write met events in its cycle");
    $display("random: %0d accesses at %0d%%, %0d counter writes met events so far", accesses,
             percent, write_with_events);
  endtask

  // A write in a cycle with known events: the written value plus those events.
  task automatic test_write_with_events();
    logic [31:0] data;
    longint writes_before;
    writes_before = write_with_events;
    event_percent = 100;
    events_on = 1;
    ticks(4);
    apb_write(event_lo(9), 32'h0000_1000, 4'hF);
    apb_write(event_lo(0), 32'h0000_2000, 4'hF);
    apb_write(event_hi(14), 32'h0000_0007, 4'hF);
    apb_write(AddrPerf + 12'h4, 32'h0000_3000, 4'hF);
    events_on = 0;
    ticks(EnergyLag + 2);
    check(write_with_events - writes_before == 3, "a counter write met no events");
    // counter 9 takes four line writes from each bank in every cycle of this test
    apb_read(event_lo(9), data);
    check(data > 32'h0000_1000, $sformatf("counter 9 lost the events of its write: %h", data));
    apb_read(event_lo(0), data);
    check(data > 32'h0000_2000, $sformatf("counter 0 lost the events of its write: %h", data));
    apb_read(event_hi(14), data);
    apb_read(AddrPerf + 12'h4, data);
    check(data > 32'h0000_3000, $sformatf("PERF 1 lost the events of its write: %h", data));
    $display("write with events: done");
  endtask

  // Read pairs at every offset around a low-word wrap, so that one LO read lands on the
  // wrapping edge and the HI read comes after it.
  task automatic test_wrap_read(input int n);
    logic [31:0] low;
    logic [31:0] high;
    bit seen_before;
    bit seen_after;
    longint windows_before;
    windows_before = window_reads;
    seen_before = 0;
    seen_after = 0;
    for (int offset = 0; offset < 12; offset++) begin
      events_on = 0;
      ticks(EnergyLag + 2);
      apb_write(event_hi(n), 32'h0000_00A0 + 32'(offset), 4'hF);
      apb_write(event_lo(n), 32'hFFFF_FFC0, 4'hF);
      stress_counter9 = 1;
      event_percent = 100;
      events_on = 1;
      ticks(offset);
      for (int pair = 0; pair < 3; pair++) begin
        apb_read(event_lo(n), low);
        apb_read(event_hi(n), high);
        if (high == 32'h0000_00A0 + 32'(offset)) seen_before = 1;
        if (high == 32'h0000_00A1 + 32'(offset)) seen_after = 1;
      end
      // a direct HI read in the cycles just after the wrap
      apb_read(event_hi(n), high);
      stress_counter9 = 0;
    end
    quiet();
    check(seen_before && seen_after, $sformatf("counter %0d: the reads did not straddle a wrap", n
          ));
    check(window_reads > windows_before, $sformatf(
          "counter %0d: no LO read in the cycle after a wrap", n));
    $display("wrap read of counter %0d: done", n);
  endtask

  // The latch holds for the next counter access only.
  task automatic test_latch_rule();
    logic [31:0] data;
    quiet();
    apb_write(event_hi(3), 32'h1111_0000, 4'hF);
    apb_write(event_lo(3), 32'hFFFF_FFFF, 4'hF);
    apb_write(event_hi(4), 32'h2222_0000, 4'hF);
    // LO 3, an unrelated register, then HI 3 returns the latch
    apb_read(event_lo(3), data);
    apb_write(event_hi(3), 32'h3333_0000, 4'hF);
    apb_read(event_hi(3), data);
    check(data == 32'h3333_0000, "a counter write did not end the latch");
    apb_read(event_lo(3), data);
    apb_read(AddrWindow, data);
    apb_write(AddrWindow, 32'd20, 4'hF);
    apb_read(event_hi(4), data);
    check(data == 32'h2222_0000, "HI of another counter returned the latch");
    apb_read(event_lo(3), data);
    apb_write(event_hi(3), 32'h4444_0000, 4'hC);
    apb_read(event_hi(3), data);
    check(data == 32'h4444_0000, "a byte write of HI read back wrong");
    // the latch keeps its word while the high word moves on
    apb_write(event_lo(3), 32'hFFFF_FFF0, 4'hF);
    apb_read(event_lo(3), data);
    event_percent = 100;
    events_on = 1;
    ticks(10);
    events_on = 0;
    ticks(4);
    apb_read(AddrWindow, data);
    check(model_counter[3][63:32] == 32'h4444_0001, "counter 3 did not carry into its high word");
    apb_read(event_hi(3), data);
    check(data == 32'h4444_0000, "HI after LO did not return the latched word");
    apb_read(event_hi(3), data);
    check(data == 32'h4444_0001, "the latch outlived its HI read");
    quiet();
    apb_write(event_lo(3), 0, 4'hF);
    apb_write(event_hi(3), 0, 4'hF);
    apb_write(event_hi(4), 0, 4'hF);
    $display("latch rule: done");
  endtask

  // The energy estimate under the reset weights, under new weights, and with the largest
  // weights and four MRAM line reads and writes in every bank and cycle.
  task automatic test_energy();
    logic [31:0] data;
    logic [31:0] low;
    logic [31:0] high;
    count_t start;
    quiet();
    apb_write(event_lo(EnergyCounter), 0, 4'hF);
    apb_write(event_hi(EnergyCounter), 0, 4'hF);
    event_percent = 30;
    events_on = 1;
    ticks(500);
    quiet();
    apb_read(event_lo(EnergyCounter), low);
    apb_read(event_hi(EnergyCounter), high);
    check({high, low} != 0, "energy estimate did not move");
    $display("energy: %0d pJ in 500 cycles at the reset weights", {high, low});

    for (int w = 0; w < 8; w++) apb_write(AddrEnergy + 12'(4 * w), 32'($urandom), 4'hF);
    event_percent = 60;
    events_on = 1;
    ticks(500);
    quiet();
    for (int w = 0; w < 8; w++) apb_write(AddrEnergy + 12'(4 * w), 32'hFFFF, 4'hF);
    start = model_counter[EnergyCounter];
    event_percent = 100;
    stress_counter9 = 1;
    events_on = 1;
    ticks(100);
    quiet();
    apb_read(event_lo(EnergyCounter), low);
    apb_read(event_hi(EnergyCounter), high);
    check({high, low} - start == 64'd100 * 4 * 14 * 64'hFFFF, $sformatf(
          "energy at full load: %0d pJ", {high, low} - start));
    for (int w = 0; w < 8; w++) begin
      apb_write(AddrEnergy + 12'(4 * w), 32'(model_weight_reset(w)), 4'hF);
      apb_read(AddrEnergy + 12'(4 * w), data);
    end
    $display("energy: done");
  endtask

  function automatic int model_weight_reset(input int w);
    int values[8] = '{180, 180, 80, 690, 10, 10, 2000, 2000};
    return values[w];
  endfunction

  // A 64-bit wrap sets INT_STATUS.counter_overflow, irq follows INT_ENABLE, and the bit is W1C.
  // A PERF wrap raises nothing.
  task automatic test_overflow();
    logic [31:0] data;
    quiet();
    apb_write(AddrIntStatus, 32'h7F, 4'hF);
    apb_read(AddrIntStatus, data);
    check(data == 0, $sformatf("INT_STATUS %h with no events", data));

    apb_write(AddrPerf, 32'hFFFF_FFF0, 4'hF);
    event_percent = 100;
    events_on = 1;
    ticks(20);
    quiet();
    apb_read(AddrPerf, data);
    check(data < 32'h0000_0100, $sformatf("PERF 0 did not wrap: %h", data));
    apb_read(AddrIntStatus, data);
    check(data[IntCounterOverflow] == 0, "a PERF wrap set counter_overflow");
    apb_write(AddrIntStatus, 32'h7F, 4'hF);

    apb_write(event_hi(9), 32'hFFFF_FFFF, 4'hF);
    apb_write(event_lo(9), 32'hFFFF_FFE0, 4'hF);
    stress_counter9 = 1;
    event_percent = 0;
    events_on = 1;
    ticks(3);
    quiet();
    apb_read(AddrIntStatus, data);
    check(data[IntCounterOverflow] == 1, "counter 9 wrapped without counter_overflow");
    check(irq == 0, "irq with INT_ENABLE clear");
    apb_write(AddrIntEnable, 32'h40, 4'hF);
    ticks(2);
    check(irq == 1, "irq low with counter_overflow set and enabled");
    apb_write(AddrIntStatus, 32'h40, 4'hF);
    ticks(2);
    check(irq == 0, "irq high after the W1C clear");
    apb_read(AddrIntStatus, data);
    check(data == 0, $sformatf("INT_STATUS %h after the clear", data));

    // the energy counter wraps too
    apb_write(event_hi(EnergyCounter), 32'hFFFF_FFFF, 4'hF);
    apb_write(event_lo(EnergyCounter), 32'hFFFF_0000, 4'hF);
    event_percent = 100;
    events_on = 1;
    ticks(10);
    quiet();
    check(irq == 1, "energy counter wrap did not raise irq");
    apb_read(AddrIntStatus, data);
    apb_write(AddrIntStatus, 32'h7F, 4'hF);
    apb_write(AddrIntEnable, 0, 4'hF);
    check(wraps_seen >= 2, "the model saw no wrap");
    $display("overflow: done");
  endtask

  // reports from the given banks in each of count cycles
  task automatic report_cycles(input logic [NUM_BANKS-1:0] banks, input err_type_e kind,
                               input int count);
    @(posedge clk);
    force_banks = banks;
    force_kind  = kind;
    repeat (count) @(posedge clk);
    #1;
    force_banks = '0;
    ticks(2);
  endtask

  task automatic pulse_source(input int source);
    case (source)
      IntEccCorrected: report_cycles(4'b0100, ERR_CORRECTED, 1);
      IntEccUncorrectable: report_cycles(4'b0010, ERR_UNCORRECTABLE, 1);
      IntEccFatal: report_cycles(4'b1000, ERR_FATAL, 1);
      IntCounterOverflow: begin
        apb_write(event_hi(9), 32'hFFFF_FFFF, 4'hF);
        apb_write(event_lo(9), 32'hFFFF_FFF8, 4'hF);
        stress_counter9 = 1;
        event_percent = 0;
        events_on = 1;
        ticks(1);
        events_on = 0;
        stress_counter9 = 0;
        ticks(EnergyLag + 2);
      end
      default: begin
        @(posedge clk);
        force_axi_write_error = source == IntAxiWriteError;
        force_restore_error = source == IntRestoreError;
        force_maint_done = source == IntMaintDone;
        @(posedge clk);
        #1;
        force_axi_write_error = 0;
        force_restore_error = 0;
        force_maint_done = 0;
        ticks(2);
      end
    endcase
  endtask

  // Each INT_STATUS source on its own: it sets only its bit, INT_ENABLE masks it from irq, a
  // write of other bits leaves it, and a write of one clears it.
  task automatic test_interrupt_sources();
    logic [31:0] data;
    logic [31:0] own;
    for (int source = 0; source < 7; source++) begin
      own = 32'(1) << source;
      quiet();
      apb_write(AddrIntEnable, 0, 4'hF);
      apb_write(AddrIntStatus, 32'h7F, 4'hF);
      apb_read(AddrIntStatus, data);
      check(data == 0, $sformatf("source %0d: INT_STATUS %h before the pulse", source, data));
      pulse_source(source);
      apb_read(AddrIntStatus, data);
      check(data == own, $sformatf("source %0d: INT_STATUS %h after the pulse", source, data));
      check(!irq, $sformatf("source %0d: irq with INT_ENABLE clear", source));
      apb_write(AddrIntEnable, ~own & 32'h7F, 4'hF);
      ticks(2);
      check(!irq, $sformatf("source %0d: irq with only the other bits enabled", source));
      apb_write(AddrIntEnable, own, 4'hF);
      ticks(2);
      check(irq, $sformatf("source %0d: no irq with its bit enabled", source));
      apb_write(AddrIntStatus, ~own, 4'hF);
      ticks(2);
      check(irq, $sformatf("source %0d: a write of the other bits cleared it", source));
      apb_write(AddrIntStatus, own, 4'hF);
      ticks(2);
      check(!irq, $sformatf("source %0d: irq after the clear", source));
      apb_read(AddrIntStatus, data);
      check(data == 0, $sformatf("source %0d: INT_STATUS %h after the clear", source, data));
      apb_write(AddrIntEnable, 0, 4'hF);
    end
    $display("interrupt sources: done");
  endtask

  // Two and four reports in one cycle, the count, overflow and the clear by any write.
  task automatic test_error_log();
    logic [31:0] data;
    quiet();
    apb_write(AddrErrCount, 0, 4'hF);
    apb_read(AddrErrInfo, data);
    check(data == 0, $sformatf("ERR_INFO %h after a clear", data));

    report_cycles(4'b1010, ERR_CORRECTED, 1);
    apb_read(AddrErrInfo, data);
    check(data[0] && data[11:10] == 2'd1 && data[2:1] == 2'd0, $sformatf(
          "two reports: ERR_INFO %h, expected bank 1 corrected", data));
    apb_read(AddrErrAddrLo, data);
    apb_read(AddrErrAddrHi, data);
    apb_read(AddrErrCount, data);
    check(data == 1, $sformatf("two reports: ERR_COUNT %h", data));

    report_cycles(4'b1111, ERR_UNCORRECTABLE, 1);
    apb_read(AddrErrInfo, data);
    check(data[11:10] == 2'd1 && data[2:1] == 2'd0, "four reports replaced the first error");
    apb_read(AddrErrCount, data);
    check(data == 5, $sformatf("four more reports: ERR_COUNT %h", data));

    // a one-byte write of any value clears
    apb_write(AddrErrCount, 32'h0000_0055, 4'h1);
    apb_read(AddrErrInfo, data);
    check(data == 0, $sformatf("ERR_INFO %h after a byte write", data));
    apb_read(AddrErrAddrLo, data);
    apb_read(AddrErrCount, data);
    report_cycles(4'b1111, ERR_FATAL, 1);
    apb_read(AddrErrInfo, data);
    check(data[0] && data[11:10] == 2'd0 && data[2:1] == 2'd2, $sformatf(
          "four reports into an empty log: ERR_INFO %h, expected bank 0 fatal", data));
    apb_read(AddrErrCount, data);
    check(data == 3, $sformatf("four reports into an empty log: ERR_COUNT %h", data));

    // 65,536 reports fill the count exactly, the next one sets overflow
    apb_write(AddrErrCount, 0, 4'hF);
    report_cycles(4'b1111, ERR_CORRECTED, 16384);
    apb_read(AddrErrCount, data);
    check(data == 32'h0000_FFFF, $sformatf("full count: ERR_COUNT %h", data));
    report_cycles(4'b0001, ERR_CORRECTED, 1);
    apb_read(AddrErrCount, data);
    check(data == 32'h8000_FFFF, $sformatf("overflow: ERR_COUNT %h", data));
    report_cycles(4'b0110, ERR_CORRECTED, 3);
    apb_read(AddrErrCount, data);
    apb_write(AddrErrCount, 32'hFFFF_FFFF, 4'hF);
    apb_read(AddrErrCount, data);
    check(data == 0, $sformatf("ERR_COUNT %h after the clear", data));
    apb_write(AddrIntStatus, 32'h7F, 4'hF);
    $display("error log: done");
  endtask

  // drops of the given counts in each of count cycles, with reports from the given banks
  task automatic drop_cycles(input logic [NUM_BANKS-1:0][1:0] lost, input int count,
                             input logic [NUM_BANKS-1:0] banks = '0);
    @(posedge clk);
    force_lost  = lost;
    force_banks = banks;
    force_kind  = ERR_CORRECTED;
    repeat (count) @(posedge clk);
    #1;
    force_lost  = '0;
    force_banks = '0;
    ticks(2);
  endtask

  // Dropped reports are counted and set the lost bit, are never logged, and the lost bit only
  // falls with a write of ERR_COUNT.
  task automatic test_error_lost();
    logic [31:0] data;
    quiet();
    apb_write(AddrErrCount, 0, 4'hF);
    drop_cycles({2'd0, 2'd0, 2'd1, 2'd0}, 1);
    apb_read(AddrErrInfo, data);
    check(data == 0, $sformatf("one drop into an empty log: ERR_INFO %h", data));
    apb_read(AddrErrCount, data);
    check(data == 32'h4000_0001, $sformatf("one drop into an empty log: ERR_COUNT %h", data));

    report_cycles(4'b0100, ERR_UNCORRECTABLE, 1);
    apb_read(AddrErrInfo, data);
    check(data[0] && data[11:10] == 2'd2 && data[2:1] == 2'd1, $sformatf(
          "a report after a drop: ERR_INFO %h, expected bank 2 uncorrectable", data));
    apb_read(AddrErrCount, data);
    check(data == 32'h4000_0001, $sformatf("a report after a drop: ERR_COUNT %h", data));

    // three drops in each bank and a report in each in one cycle add 16
    drop_cycles({2'd3, 2'd3, 2'd3, 2'd3}, 1, 4'b1111);
    apb_read(AddrErrCount, data);
    check(data == 32'h4000_0011, $sformatf("reports and drops of four banks: ERR_COUNT %h", data));

    apb_write(AddrErrCount, 32'h0000_0001, 4'h1);
    apb_read(AddrErrCount, data);
    check(data == 0, $sformatf("ERR_COUNT %h after the clear of a lost log", data));

    // drops fill the count and then set overflow
    drop_cycles({2'd3, 2'd3, 2'd3, 2'd3}, 5461);
    apb_read(AddrErrCount, data);
    check(data == 32'h4000_FFFC, $sformatf("65,532 drops: ERR_COUNT %h", data));
    drop_cycles({2'd0, 2'd0, 2'd3, 2'd2}, 1);
    apb_read(AddrErrCount, data);
    check(data == 32'hC000_FFFF, $sformatf("drops past the full count: ERR_COUNT %h", data));
    apb_write(AddrErrCount, 0, 4'hF);
    apb_write(AddrIntStatus, 32'h7F, 4'hF);
    $display("error lost: done, %0d drops so far", drops_seen);
  endtask

  // Random reports with reads of the log, clears and interrupt clears, all against the model.
  task automatic test_error_random(input int accesses, input int percent);
    logic [31:0] data;
    logic [11:0] log_regs[5] = '{
        AddrErrAddrLo,
        AddrErrAddrHi,
        AddrErrInfo,
        AddrErrCount,
        AddrIntStatus
    };
    longint clears_before;
    clears_before = clears_with_reports;
    report_percent = percent;
    reports_on = 1;
    for (int i = 0; i < accesses; i++) begin
      int pick;
      pick = int'($urandom % 100);
      if (pick < 60) apb_read(log_regs[$urandom%5], data);
      else if (pick < 80) apb_write(AddrErrCount, $urandom, 4'($urandom));
      else apb_write(AddrIntStatus, $urandom, 4'($urandom));
      if ($urandom % 3 == 0) ticks(int'($urandom % 4));
    end
    reports_on = 0;
    ticks(2);
    check(clears_with_reports > clears_before, "no clear met a report at its edge");
    $display("error random: %0d accesses at %0d%%, %0d reports, %0d clears met reports so far",
             accesses, percent, reports_seen, clears_with_reports);
  endtask

  // A start reaches maint_cmd with the written fields, and nothing changes while busy.
  task automatic test_maint_cmd();
    logic [31:0] data;
    int starts_before;
    starts_before = starts_seen;
    maint_busy = 1'b0;
    apb_write(AddrMaintAddrLo, $urandom, 4'hF);
    apb_write(AddrMaintAddrHi, $urandom, 4'hF);
    apb_read(AddrMaintAddrLo, data);
    apb_read(AddrMaintAddrHi, data);
    apb_write(AddrMaintCmd, 32'h8000_000B, 4'hF);
    apb_read(AddrMaintCmd, data);
    maint_busy = 1'b1;
    apb_read(AddrMaintCmd, data);
    check(data == 32'h8000_000B, $sformatf("MAINT_CMD %h while busy", data));
    apb_read(AddrStatus, data);
    check(data[2], "STATUS.maint_busy low while busy");
    apb_write(AddrMaintCmd, 32'h8000_0004, 4'hF);
    apb_write(AddrMaintCmd, 32'h0000_0002, 4'hF);
    apb_read(AddrMaintCmd, data);
    check(data == 32'h8000_000B, $sformatf("a write while busy changed MAINT_CMD to %h", data));
    maint_busy = 1'b0;
    apb_read(AddrStatus, data);
    apb_write(AddrMaintCmd, 32'h8000_0002, 4'h8);
    apb_write(AddrMaintCmd, 32'h0000_0004, 4'h1);
    apb_read(AddrMaintCmd, data);
    apb_write(AddrMaintAddrLo, $urandom, 4'h5);
    apb_write(AddrMaintCmd, 32'hFFFF_FFF0, 4'hE);
    apb_write(AddrMaintCmd, 32'h0000_0000, 4'hF);
    check(starts_seen == starts_before + 3, $sformatf(
          "%0d starts, expected 3", starts_seen - starts_before));
    $display("maintenance command: done");
  endtask

  // rst_n low for exactly one rising edge, with l2_ready low alongside as the top level gates it
  task automatic short_reset();
    rst_n = 1'b0;
    l2_ready = 1'b0;
    tick();
    rst_n = 1'b1;
    ticks(3);
    l2_ready = 1'b1;
    tick();
  endtask

  // A one-cycle reset with an enabled interrupt pending, then one in the middle of event
  // traffic. irq, INT_STATUS, INT_ENABLE and the counters must come back at their reset values,
  // and no checker property may fire on the first edge after the reset.
  task automatic test_short_reset();
    logic [31:0] data;
    quiet();
    apb_write(AddrIntEnable, 32'(1) << IntMaintDone, 4'hF);
    pulse_source(IntMaintDone);
    check(irq, "short reset: no irq before the reset");
    short_reset();
    check(!irq, "short reset: irq after the reset");
    apb_read(AddrIntStatus, data);
    check(data == 0, $sformatf("short reset: INT_STATUS %h", data));
    apb_read(AddrIntEnable, data);
    check(data == 0, $sformatf("short reset: INT_ENABLE %h", data));
    test_reset_values();

    event_percent = 50;
    events_on = 1;
    ticks(40);
    short_reset();
    ticks(40);
    quiet();
    test_reset_values();
    $display("short reset: done");
  endtask

  // SEQUENCE
  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    events_on = 0;
    stress_counter9 = 0;
    event_percent = 0;
    expected_read = '0;
    reports_on = 0;
    report_percent = 0;
    lost_percent = 0;
    force_banks = '0;
    force_lost = '0;
    force_kind = ERR_CORRECTED;
    force_axi_write_error = 0;
    force_restore_error = 0;
    force_maint_done = 0;
    maint_busy = 1'b0;
    l2_ready = 1'b0;
    rst_n = 1'b0;
    ticks(5);
    rst_n = 1'b1;
    ticks(3);
    l2_ready = 1'b1;
    tick();

    test_reset_values();
    test_write_with_events();
    test_latch_rule();
    test_wrap_read(9);
    test_wrap_read(0);
    test_energy();
    test_overflow();
    test_random(3000, 40);
    test_random(2000, 90);
    test_random(1000, 5);
    test_interrupt_sources();
    test_error_log();
    test_error_random(2000, 10);
    test_error_random(1000, 70);
    test_error_lost();
    lost_percent = 5;
    test_error_random(2000, 10);
    lost_percent = 0;
    test_maint_cmd();
    test_short_reset();

    report("tb_regs");
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on BLKSEQ */
