// Random read and write test of the RAM wrappers and the clock gate.
module tb_ram;
  import bt_tb_pkg::*;

  localparam int SpDepth = 1024;
  localparam int SpWidth = 624;
  localparam int SpAddrW = $clog2(SpDepth);
  localparam int TpDepth = 3072;
  localparam int TpWidth = 533;
  localparam int TpAddrW = $clog2(TpDepth);
  localparam int HotAddresses = 16;

  logic clk = 1'b0;
  logic tb_reset;

  always #5 clk = ~clk;

  bt_tb_watchdog #(.MAX_CYCLES(200_000)) u_watchdog (.clk(clk));

  function automatic logic [SpWidth-1:0] random_sp_word();
    logic [SpWidth-1:0] value = '0;
    for (int i = 0; i < SpWidth; i += 32) value = (value << 32) | SpWidth'($urandom);
    return value;
  endfunction

  function automatic logic [TpWidth-1:0] random_tp_word();
    logic [TpWidth-1:0] value = '0;
    for (int i = 0; i < TpWidth; i += 32) value = (value << 32) | TpWidth'($urandom);
    return value;
  endfunction

  // Half the accesses go to a few addresses, so reads find written data and collide with writes.
  function automatic int unsigned pick_address(input int unsigned depth, input int unsigned base);
    if ($urandom_range(1, 0) == 1) return base + $urandom_range(HotAddresses - 1, 0);
    return $urandom_range(depth - 1, 0);
  endfunction

  // SINGLE PORT
  logic               sp_en;
  logic               sp_we;
  logic [SpAddrW-1:0] sp_addr;
  logic [SpWidth-1:0] sp_wdata;
  logic [SpWidth-1:0] sp_rdata;

  logic [SpWidth-1:0] sp_model        [SpDepth];
  bit                 sp_written      [SpDepth];
  logic [SpWidth-1:0] sp_expected;
  bit                 sp_expect_known;
  bit                 sp_expect_valid;

  bt_ram_sp #(
      .DEPTH(SpDepth),
      .WIDTH(SpWidth)
  ) u_ram_sp (
      .clk    (clk),
      .en_i   (sp_en),
      .we_i   (sp_we),
      .addr_i (sp_addr),
      .wdata_i(sp_wdata),
      .rdata_o(sp_rdata)
  );

  // TWO PORT
  logic                      tp_rd_en;
  logic        [TpAddrW-1:0] tp_rd_addr;
  logic        [TpWidth-1:0] tp_rd_data;
  logic                      tp_wr_en;
  logic        [TpAddrW-1:0] tp_wr_addr;
  logic        [TpWidth-1:0] tp_wr_data;

  logic        [TpWidth-1:0] tp_model        [TpDepth];
  bit                        tp_written      [TpDepth];
  logic        [TpWidth-1:0] tp_expected;
  bit                        tp_expect_known;
  bit                        tp_expect_valid;
  int unsigned               tp_collisions;

  bt_ram_1r1w #(
      .DEPTH(TpDepth),
      .WIDTH(TpWidth)
  ) u_ram_1r1w (
      .clk      (clk),
      .rd_en_i  (tp_rd_en),
      .rd_addr_i(tp_rd_addr),
      .rd_data_o(tp_rd_data),
      .wr_en_i  (tp_wr_en),
      .wr_addr_i(tp_wr_addr),
      .wr_data_i(tp_wr_data)
  );

  // CLOCK GATE
  logic               gate_enable;
  logic               gate_test_enable;
  logic               gated_clk;
  int unsigned        gated_edges;
  int unsigned        expected_edges;
  logic        [15:0] source_count;
  logic        [15:0] captured_count;
  logic        [15:0] source_before_edge;
  bit                 gated_this_cycle;

  bt_clock_gate u_clock_gate (
      .clk_i        (clk),
      .enable_i     (gate_enable),
      .test_enable_i(gate_test_enable),
      .clk_o        (gated_clk)
  );

  // A flop on the gated clock must sample what a flop on clk held before the same edge.
  always_ff @(posedge clk) begin
    source_count <= source_count + 1'b1;
  end

  always_ff @(posedge gated_clk) begin
    captured_count <= source_count;
    if (tb_reset) begin
      gated_edges <= 0;
    end else begin
      gated_edges <= gated_edges + 1;
    end
  end

  // CHECKS
  task automatic check_outputs();
    if (sp_expect_valid && sp_expect_known) begin
      check(sp_rdata === sp_expected, "bt_ram_sp read data mismatch");
    end
    if (tp_expect_valid && tp_expect_known) begin
      check(tp_rd_data === tp_expected, "bt_ram_1r1w read data mismatch");
    end
    if (gated_this_cycle) begin
      check(captured_count === source_before_edge, $sformatf(
            "gated flop captured %0d, expected %0d", captured_count, source_before_edge));
    end
    check(gated_edges == expected_edges, $sformatf(
          "gated edges %0d, expected %0d", gated_edges, expected_edges));
  endtask

  // STIMULUS
  // Inputs change at the falling edge, and the model arrays record what each rising edge does.
  task automatic drive_cycle(input bit sp_allowed, input bit tp_allowed);
    sp_en = sp_allowed && ($urandom_range(3, 0) != 0);
    sp_we = $urandom_range(1, 0) == 1;
    sp_addr = SpAddrW'(pick_address(SpDepth, 100));
    sp_wdata = random_sp_word();

    tp_wr_en = tp_allowed && ($urandom_range(1, 0) == 1);
    tp_wr_addr = TpAddrW'(pick_address(TpDepth, 3000));
    tp_wr_data = random_tp_word();
    tp_rd_en = tp_allowed && ($urandom_range(3, 0) != 0);
    tp_rd_addr = ($urandom_range(3, 0) == 0) ? tp_wr_addr : TpAddrW'(pick_address(TpDepth, 3000));

    gate_enable = $urandom_range(2, 0) != 0;
    gate_test_enable = $urandom_range(15, 0) == 0;
    gated_this_cycle = gate_enable || gate_test_enable;
    source_before_edge = source_count;

    @(posedge clk);

    // A write leaves the read data undefined until the next read.
    if (sp_en && sp_we) begin
      sp_model[sp_addr]   = sp_wdata;
      sp_written[sp_addr] = 1'b1;
      sp_expect_valid     = 1'b0;
    end else if (sp_en) begin
      sp_expected     = sp_model[sp_addr];
      sp_expect_known = sp_written[sp_addr];
      sp_expect_valid = 1'b1;
    end

    // The read sees the array before this edge's write.
    if (tp_rd_en) begin
      tp_expected     = tp_model[tp_rd_addr];
      tp_expect_known = tp_written[tp_rd_addr];
      tp_expect_valid = 1'b1;
      if (tp_wr_en && tp_wr_addr == tp_rd_addr && tp_expect_known) tp_collisions++;
    end
    if (tp_wr_en) begin
      tp_model[tp_wr_addr]   = tp_wr_data;
      tp_written[tp_wr_addr] = 1'b1;
    end

    if (gated_this_cycle) expected_edges++;

    @(negedge clk);
    check_outputs();
  endtask

  int unsigned num_cycles;

  initial begin
    if (!$value$plusargs("cycles=%d", num_cycles)) num_cycles = 20_000;
    sp_en = 1'b0;
    sp_we = 1'b0;
    tp_rd_en = 1'b0;
    tp_wr_en = 1'b0;
    gate_enable = 1'b0;
    gate_test_enable = 1'b0;
    sp_expect_valid = 1'b0;
    tp_expect_valid = 1'b0;
    gated_this_cycle = 1'b0;
    tp_collisions = 0;
    expected_edges = 0;

    // The arrays start random, so only written words are checked.
    for (int i = 0; i < SpDepth; i++) sp_written[i] = 1'b0;
    for (int i = 0; i < TpDepth; i++) tp_written[i] = 1'b0;

    // Hold the gate open while the edge counter clears.
    tb_reset = 1'b1;
    gate_enable = 1'b1;
    repeat (2) @(negedge clk);
    tb_reset = 1'b0;
    for (int unsigned n = 0; n < num_cycles; n++) begin
      drive_cycle(1'b1, 1'b1);
    end

    // Idle cycles keep the last read data.
    repeat (4) drive_cycle(1'b0, 1'b0);

    check(tp_collisions > 0, "no read-first collision was exercised");
    $display("tb_ram: %0d cycles, %0d same-address read and write pairs, %0d gated edges",
             num_cycles, tp_collisions, gated_edges);
    report("tb_ram");
    $finish;
  end

endmodule
