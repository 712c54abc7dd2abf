// MSHR reads held on the memory read channel against writes of their line, included inside tb_bank.

  // WATCHED LINE
  line_t read_watch_line;
  bit read_watch_on = 0;
  int unsigned read_watch_read_cycles = 0;  // cycles with a read of the line presented
  int unsigned read_watch_evictions = 0;
  int unsigned read_watch_evictions_reading = 0;  // allocated while a read of the line was presented
  int unsigned other_evictions_reading = 0;
  data_t read_watch_values[$];  // every value the line has had since the watch began
  data_t read_watch_writes[$];

  always @(posedge clk) begin
    if (rst_n && read_watch_on) begin
      automatic bit reading = mem_if.rd_valid && mem_if.rd_line == read_watch_line
          && int'(mem_if.rd_entry) != REFETCH_ENTRY;
      automatic data_t value = golden_line(read_watch_line);
      if (read_watch_values.size() == 0 || read_watch_values[read_watch_values.size()-1] != value)
        read_watch_values.push_back(value);
      if (reading) read_watch_read_cycles++;
      if (dut.u_data.u_mshr.evict_alloc.valid) begin
        if (dut.u_data.u_mshr.evict_alloc.line == read_watch_line) begin
          read_watch_evictions++;
          if (reading) read_watch_evictions_reading++;
        end else if (reading) begin
          other_evictions_reading++;
        end
      end
      if (mem_if.wr_valid && mem_if.wr_ready && mem_if.wr_line == read_watch_line)
        read_watch_writes.push_back(mem_if.wr_data);
    end
  end

  function automatic void start_watch(input line_t line);
    /*verilator no_inline_task*/
    read_watch_line = line;
    read_watch_read_cycles = 0;
    read_watch_evictions = 0;
    read_watch_evictions_reading = 0;
    other_evictions_reading = 0;
    read_watch_values.delete();
    read_watch_writes.delete();
    read_watch_on = 1;
  endfunction

  task automatic wait_read_presented(input string name);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    while (!(mem_if.rd_valid && mem_if.rd_line == read_watch_line)) begin
      if (cycle - start > 2000) fail($sformatf("%s: no memory read of %h", name, read_watch_line));
      tick();
    end
  endtask

  // Every memory write of the watched line must carry a value the line has had.
  function automatic void check_watch_writes(input string name);
    /*verilator no_inline_task*/
    foreach (read_watch_writes[i]) begin
      bit known = 0;
      foreach (read_watch_values[j]) if (read_watch_values[j] == read_watch_writes[i]) known = 1;
      if (!known)
        fail($sformatf("%s: memory write %0d of %h carries a value the line never had, %s", name,
                       i, read_watch_line, line_diff(golden_line(read_watch_line), read_watch_writes[i])));
    end
  endfunction

  // READ HELD AGAINST AN EVICTION OF ITS LINE
  // The read of A is chosen and held by the memory model, then requests that write A reach the
  // bank behind it, with a miss whose dirty victim shows that evictions are still allocated. No
  // eviction of A may be allocated while its read waits. In the second part the eviction of C
  // does follow the MSHR read of C: an atomic from a core with no usable way reads C and writes
  // its result to memory.
  task automatic test_read_evict();
    /*verilator no_inline_task*/
    localparam string Name = "read_evict";
    localparam int unsigned HoldCycles = 300;
    int unsigned set = 6;
    line_t a = make_line(set, 5101);
    line_t b = make_line(set, 5102);
    line_t d = make_line(set, 5103);
    line_t c = make_line(set + 1, 5104);
    op_t atomic;
    data_t expected;
    logic [63:0] old;
    int unsigned sent_before;
    bit maint_finished = 0;
    longint unsigned start;
    send_percent = 100;
    msg_ready_percent = 100;

    // D dirty in core 3's only way
    cfg.sram_way_mask[3] = 4'b0001;
    cfg.mram_way_mask[3] = '0;
    tick(2);
    do_op(3, OP_STORE, d);
    do_op(3, OP_EVICT, d);
    tick(100);

    // read of A chosen and held
    start_watch(a);
    tb_bank_pkg::rd_ready_percent = 0;
    push_kind(0, OP_LOAD, a);
    wait_read_presented(Name);
    sent_before = requests_sent;

    // writers of A behind it, the store first, and a miss on B that evicts D
    push_kind(1, OP_STORE, a);
    start = cycle;
    while (requests_sent == sent_before) begin
      if (cycle - start > 200) fail($sformatf("%s: the store to %h was not sent", Name, a));
      tick();
    end
    push_kind(2, OP_CLEAN_SHARED, a);
    push_kind(3, OP_LOAD, b);
    push_kind(3, OP_CLEAN_INVALID, a);

    // The clean-invalidate by address goes last. Its pass is taken ahead of core requests and
    // runs again while its line is held, and sent with the others it kept the miss on B out of
    // the pipeline for the whole hold.
    start = cycle;
    while (other_evictions_reading == 0 || requests_sent - sent_before != 4
           || dut.replay_valid == '0) begin
      if (cycle - start > 1000)
        fail($sformatf("%s: the miss on %h and the requests for %h did not reach the bank", Name,
                       b, a));
      tick();
    end
    tick(20);
    fork
      begin
        longint unsigned accepted;
        longint unsigned done;
        run_maint(MAINT_CLEAN_INV_ADDR, 0, 0, a, accepted, done);
        maint_finished = 1;
      end
    join_none
    tick(HoldCycles);
    expect_that(requests_sent - sent_before == 4, $sformatf(
                "%s: %0d of the 4 requests behind the read reached the bank", Name,
                requests_sent - sent_before));
    expect_that(read_watch_read_cycles >= HoldCycles, $sformatf(
                "%s: the read of %h was presented for %0d cycles, not held", Name, a,
                read_watch_read_cycles));
    expect_that(mem_if.rd_valid && mem_if.rd_line == a, $sformatf(
                "%s: the held read is no longer the read of %h", Name, a));
    expect_that(other_evictions_reading != 0, $sformatf(
                "%s: the victim %h of the miss on %h was not evicted while the read waited", Name,
                d, b));
    expect_that(read_watch_evictions_reading == 0, $sformatf(
                "%s: %0d evictions of %h allocated while its MSHR read waited", Name,
                read_watch_evictions_reading, a));

    // release, then every answer and write of A against the model
    tb_bank_pkg::rd_ready_percent = 100;
    wait_all();
    start = cycle;
    while (!maint_finished) begin
      if (cycle - start > 20000) fail($sformatf("%s: the clean-invalidate of %h never ended", Name, a));
      tick();
    end
    tick(200);
    $display("%s: read of %h presented %0d cycles, %0d evictions of it, %0d memory writes of it",
             Name, a, read_watch_read_cycles, read_watch_evictions, read_watch_writes.size());
    check_watch_writes(Name);
    expect_that(read_watch_writes.size() != 0, $sformatf(
                "%s: the store to %h was never written to memory by the cleans", Name, a));
    expect_that(memory_line(a) == golden_line(a), $sformatf(
                "%s: memory of %h is stale after the clean-invalidate, %s", Name, a,
                line_diff(golden_line(a), memory_line(a))));

    // atomic on C with no way to fill: its result is an eviction of C behind the read of C
    cfg.sram_way_mask[2] = '0;
    cfg.mram_way_mask[2] = '0;
    tick(2);
    start_watch(c);
    atomic = new_op(OP_ATOMIC, c);
    atomic.amo = AMO_ADD;
    atomic.size64 = 1;
    atomic.offset = 16;
    old = line_field(golden_line(c), atomic.offset, 1);
    expected = golden_line(c);
    expected[atomic.offset*8+:64] = atomic_result(AMO_ADD, 1, old, atomic.operand, atomic.swap);
    tb_bank_pkg::rd_ready_percent = 0;
    push(2, atomic);
    wait_read_presented(Name);
    tick(HoldCycles);
    expect_that(read_watch_read_cycles >= HoldCycles && read_watch_evictions == 0, $sformatf(
                "%s: read of %h presented %0d cycles, %0d evictions of it before the read", Name,
                c, read_watch_read_cycles, read_watch_evictions));
    tb_bank_pkg::rd_ready_percent = 100;
    wait_core(2);
    start = cycle;
    while (read_watch_writes.size() == 0) begin
      if (cycle - start > 2000) fail($sformatf("%s: the atomic result of %h never reached memory", Name, c));
      tick();
    end
    tick(100);
    $display("%s: atomic on %h: read presented %0d cycles, %0d evictions, %0d memory writes", Name, c,
             read_watch_read_cycles, read_watch_evictions, read_watch_writes.size());
    expect_that(read_watch_evictions == 1 && read_watch_evictions_reading == 0, $sformatf(
                "%s: %0d evictions of %h, %0d of them while its read was presented", Name,
                read_watch_evictions, c, read_watch_evictions_reading));
    expect_that(read_watch_writes.size() == 1 && read_watch_writes[0] == expected, $sformatf(
                "%s: %0d memory writes of %h, the first %s", Name, read_watch_writes.size(), c,
                line_diff(expected, read_watch_writes[0])));
    expect_that(golden_line(c) == expected, $sformatf(
                "%s: the model's value of %h is not the atomic result", Name, c));
    read_watch_on = 0;

    cfg.sram_way_mask[2] = '1;
    cfg.mram_way_mask[2] = '1;
    cfg.sram_way_mask[3] = '1;
    cfg.mram_way_mask[3] = '1;
    tick(2);
    evict_all();
    read_back('{a, b, c, d});
  endtask
