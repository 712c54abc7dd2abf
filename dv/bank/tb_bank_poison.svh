  // POISONED LINE WITH GOOD DATA
  // A fill answered with an RRESP error leaves the line poisoned in its way state, while its
  // data is written with a good code. Every later data response for the line must carry poison,
  // so a read hit of another core in SRAM and in MRAM must too, with no ECC error counted.
  task automatic test_poison_hit();
    /*verilator no_inline_task*/
    line_t sram_line = make_line(3, 2501);
    line_t mram_line = make_line(4, 2502);
    tag_row_t row;
    send_percent = 100;

    // SRAM fill
    cfg.mram_way_mask[1] = '0;
    tb_bank_pkg::fill_error_line = sram_line;
    tb_bank_pkg::fill_error_armed = 1;
    poison_expected[sram_line] = 1;
    do_op(1, OP_LOAD, sram_line);
    expect_that(last_poison[1], $sformatf("poison_hit: fill of %h with an RRESP error was not poisoned", sram_line));
    cfg.mram_way_mask[1] = '1;

    // MRAM fill
    tb_bank_pkg::fill_error_line = mram_line;
    tb_bank_pkg::fill_error_armed = 1;
    poison_expected[mram_line] = 1;
    do_op(1, OP_LOAD, mram_line);
    expect_that(last_poison[1], $sformatf("poison_hit: fill of %h with an RRESP error was not poisoned", mram_line));
    tb_bank_pkg::fill_error_armed = 0;
    evict_all();
    tick(200);
    read_tag_row(4, row);
    expect_that(row_poison(row, mram_line), $sformatf("poison_hit: the way state of %h is not poisoned", mram_line));

    // read hits of other cores
    mark_events();
    do_op(2, OP_LOAD, sram_line);
    expect_that(events_since(EV_READ_HIT_SRAM) == 1,
                $sformatf("poison_hit: the load of %h was not a read hit in SRAM", sram_line));
    expect_that(last_poison[2], $sformatf("poison_hit: the SRAM read hit of poisoned line %h had no poison", sram_line));
    do_op(3, OP_LOAD, mram_line);
    expect_that(events_since(EV_READ_HIT_MRAM) == 1,
                $sformatf("poison_hit: the load of %h was not a read hit in MRAM", mram_line));
    expect_that(last_poison[3], $sformatf("poison_hit: the MRAM read hit of poisoned line %h had no poison", mram_line));
    expect_that(events_since(EV_ECC_CORRECTED) == 0 && events_since(EV_ECC_UNCORRECTABLE) == 0,
                "poison_hit: an ECC error was counted on lines with good data");
    evict_all();
  endtask
