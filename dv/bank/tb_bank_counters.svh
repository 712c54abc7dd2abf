  // DEAD WRITEBACKS
  // Core 0 has no usable way while it stores the lines, so their fills bypass the L2 and it
  // holds them in M with no L2 copy. Every signature is then marked dead in learned mode and
  // the lines are written back. Each WriteBack is a bypass decision: it goes to memory and
  // counts in event 11, except the one made while the bank's counter is 15, which allocates.
  // The counter and the event count are compared with a model of that rule.
  task automatic write_decisions(input place_decision_t value);
    /*verilator no_inline_task*/
    for (int index = 0; index < PLACE_ENTRIES; index++) begin
      decision_write = 1'b1;
      decision_index = SIG_INDEX_W'(index);
      decision_value = value;
      tick();
    end
    decision_write = 1'b0;
    tick(20);
  endtask

  task automatic test_bypass_writeback();
    /*verilator no_inline_task*/
    line_t lines[$];
    place_decision_t dead = '{valid: 1'b1, mram: 1'b0, dead: 1'b1};
    int unsigned model_count = 0;
    int unsigned model_bypasses = 0;
    int unsigned model_allocations = 0;
    int unsigned memory_writes = 0;
    int unsigned allocated = 0;
    send_percent = 100;
    for (int i = 0; i < 20; i++) lines.push_back(make_line(i % SETS, 2400 + i));

    cfg.sram_way_mask[0] = '0;
    cfg.mram_way_mask[0] = '0;
    foreach (lines[i]) do_op(0, OP_STORE, lines[i]);
    cfg.sram_way_mask[0] = '1;
    cfg.mram_way_mask[0] = '1;
    expect_that(dut.u_pipe.bypass_count == 4'd0,
                "bypass_writeback: the bypass counter moved while placement was static");

    write_decisions(dead);
    cfg.place_learned = 1;
    tick(20);
    mark_events();
    foreach (lines[i]) begin
      int unsigned writes_before = tb_bank_pkg::writes_of.exists(lines[i]) ? tb_bank_pkg::writes_of[lines[i]] : 0;
      do_op(0, OP_EVICT, lines[i]);
      tick(100);
      if (model_count == 15) model_allocations++;
      else model_bypasses++;
      model_count = (model_count + 1) % 16;
      if (tb_bank_pkg::writes_of.exists(lines[i]) && tb_bank_pkg::writes_of[lines[i]] > writes_before) begin
        memory_writes++;
      end else begin
        allocated++;
      end
    end
    $display("bypass_writeback: counter %0d (model %0d), event 11 %0d (model %0d), memory writes %0d, allocated %0d (model %0d and %0d)",
             dut.u_pipe.bypass_count, model_count, events_since(EV_BYPASS), model_bypasses,
             memory_writes, allocated, model_bypasses, model_allocations);
    expect_that(int'(dut.u_pipe.bypass_count) == model_count,
                $sformatf("bypass_writeback: the bypass counter is %0d, the model has %0d",
                          dut.u_pipe.bypass_count, model_count));
    expect_that(events_since(EV_BYPASS) == model_bypasses,
                $sformatf("bypass_writeback: event 11 counted %0d bypasses, the model has %0d",
                          events_since(EV_BYPASS), model_bypasses));
    expect_that(memory_writes == model_bypasses && allocated == model_allocations,
                $sformatf("bypass_writeback: %0d WriteBacks went to memory and %0d allocated, the model has %0d and %0d",
                          memory_writes, allocated, model_bypasses, model_allocations));

    cfg.place_learned = 0;
    evict_all();
    read_back(lines);
  endtask
