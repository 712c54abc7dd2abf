  // CLEANS OF A POISONED DIRTY LINE
  // A WriteBack with poison set leaves a dirty line whose way state is poisoned. A CleanShared or
  // CleanInvalid from another core must write it to memory with poison, whether the bank drains
  // it at once or after snooping a core that read it, in SRAM and in MRAM.
  task automatic poisoned_writeback(input int core, input line_t line);
    /*verilator no_inline_task*/
    op_t op = new_op(OP_EVICT, line);
    key_t k = key(core, line);
    expect_that(state_of(core, line) == ST_M,
                $sformatf("clean_poison: core %0d does not hold %h in M", core, line));
    wb_buffer[k] = l1_data[k];
    drop(core, line);
    ops_pushed[core]++;
    issue(core, op, REQ_WRITE_BACK);
    send_queue[core][send_queue[core].size()-1].poison = 1'b1;
    wait_core(core);
  endtask

  function automatic bit in_mram_row(input tag_row_t row, input line_t line);
    for (int w = 0; w < MRAM_WAYS; w++)
      if (row.line_valid[w] && row.tag[w] == tag_of(line)) return 1;
    return 0;
  endfunction

  task automatic clean_poisoned(input op_kind_e kind, input line_t line, input bit mram,
                                input bit snooped);
    /*verilator no_inline_task*/
    string label = $sformatf("clean_poison: %s of %h", kind.name(), line);
    tag_row_t row;
    int unsigned writes_before;
    int unsigned poisoned_before;
    label = {label, mram ? " in MRAM" : " in SRAM"};
    if (snooped) label = {label, " after a snoop"};
    poison_expected[line] = 1;

    // poisoned dirty line
    if (mram) cfg.sram_way_mask[0] = '0;
    else cfg.mram_way_mask[0] = '0;
    do_op(0, OP_STORE, line);
    poisoned_writeback(0, line);
    cfg.sram_way_mask[0] = '1;
    cfg.mram_way_mask[0] = '1;
    read_tag_row(line[2+:SET_W], row);
    expect_that(in_mram_row(row, line) == mram, $sformatf("%s: the line is not in its region", label));
    if (mram)
      expect_that(row_poison(row, line), $sformatf("%s: the way state is not poisoned", label));

    // a reader to snoop
    if (snooped) begin
      do_op(2, OP_LOAD, line);
      expect_that(last_poison[2], $sformatf("%s: the read of the poisoned line had no poison", label));
    end

    // the clean
    writes_before = tb_bank_pkg::writes_of.exists(line) ? tb_bank_pkg::writes_of[line] : 0;
    poisoned_before = poisoned_writes_of(line);
    do_op(3, kind, line);
    expect_that(tb_bank_pkg::writes_of.exists(line) && tb_bank_pkg::writes_of[line] == writes_before + 1,
                $sformatf("%s: the line was not written to memory exactly once", label));
    expect_that(poisoned_writes_of(line) == poisoned_before + 1,
                $sformatf("%s: the memory write carries no poison", label));
  endtask

  task automatic test_clean_poison();
    /*verilator no_inline_task*/
    int unsigned tag = 2601;
    send_percent = 100;
    for (int region = 0; region < 2; region++) begin
      for (int snooped = 0; snooped < 2; snooped++) begin
        clean_poisoned(OP_CLEAN_SHARED, make_line(5 + region, tag), region == 1, snooped == 1);
        tag++;
        clean_poisoned(OP_CLEAN_INVALID, make_line(5 + region, tag), region == 1, snooped == 1);
        tag++;
      end
    end
    evict_all();
  endtask
