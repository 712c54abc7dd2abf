// Assertions that a line copy held in an MSHR is never written into a way newer than the copy.
`ifndef SYNTHESIS
module bt_bank_copy_checker
  import bt_pkg::*;
  import bt_bank_pkg::*;
#(
    parameter int SETS = 1024,
    localparam int SET_W = $clog2(SETS),
    localparam int STAMP_W = 48
) (
    input logic clk,
    input logic rst_n,

    // P3 SRAM data write
    input logic                   p3_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [LINE_ADDR_W-1:0] p3_line,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   sram_write,
    input logic [            1:0] sram_way,

    // P4 pass and its MRAM write and MSHR command
    /* verilator lint_off UNUSEDSIGNAL */
    input pass_t                      p4_pass,
    input mshr_cmd_t                  mshr_cmd,
    input mshr_t     [     MSHRS-1:0] mshr,
    input logic      [MRAM_TAG_W-1:0] mram_read_tag,
    input logic      [MRAM_TAG_W-1:0] mram_rsp_tag,
    input logic      [RD_ENTRY_W-1:0] fill_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       p4_commit,
    input logic                       mram_write,
    input logic      [MRAM_WAY_W-1:0] mram_way,

    // MSHR buffer loads outside the pipeline
    input logic mram_read,
    input logic mram_rsp_valid,
    input logic fill_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // STAMPS
  // Every way of every set keeps the stamp of its latest data write, and every MSHR the stamp
  // of the moment its buffer took its line. An MRAM read returns the row as it was when it
  // was issued, so its line takes the stamp of the issue.
  logic [STAMP_W-1:0] now;
  logic [STAMP_W-1:0] way_stamp[SETS][NUM_WAYS];
  logic [MSHRS-1:0] copy_valid;
  logic [MSHRS-1:0][STAMP_W-1:0] copy_stamp;
  logic [MSHRS-1:0][STAMP_W-1:0] read_stamp;

  // P4 WAY WRITES
  logic sram_write_q;
  logic [1:0] sram_way_q;
  logic [SET_W-1:0] sram_set_q;
  logic [SET_W-1:0] set;
  logic [MSHR_W-1:0] index;
  logic from_mshr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sram_write_q <= 1'b0;
    end else begin
      sram_write_q <= p3_valid && sram_write;
      sram_way_q   <= sram_way;
      sram_set_q   <= p3_line[2+:SET_W];
    end
  end

  assign set = p4_pass.line[2+:SET_W];
  assign index = p4_pass.index[MSHR_W-1:0];
  assign from_mshr = p4_pass.valid && p4_commit && p4_pass.source == SOURCE_MSHR;

  // WRITES FROM A COPY
  // A completion pass writes its MSHR's line into a way. The copy must be at least as new
  // as the way's latest write, and a write from an MSHR with no known copy fails too, so
  // that a lost load cannot let the check pass unseen.
  logic sram_from_copy;
  logic mram_from_copy;
  logic sram_stale  /*verilator public_flat_rd*/;
  logic mram_stale  /*verilator public_flat_rd*/;
  logic [WAY_W-1:0] mram_full_way;

  assign mram_full_way = WAY_W'(SRAM_WAYS) + WAY_W'(mram_way);
  assign sram_from_copy = from_mshr && sram_write_q;
  assign mram_from_copy = from_mshr && mram_write;
  // The stamps are compared outside the properties, because a property that indexes the array
  // makes the simulator sample the whole array every cycle.
  assign sram_stale = copy_stamp[index] < way_stamp[set][WAY_W'(sram_way_q)];
  assign mram_stale = copy_stamp[index] < way_stamp[set][mram_full_way];

  a_copy_known :
  assert property (sram_from_copy || mram_from_copy |-> copy_valid[index])
  else
    $error(
        "bank: MSHR %0d writes line %h into a way with no copy of its data", index, p4_pass.line
    );

  a_sram_copy_not_older :
  assert property (sram_from_copy && copy_valid[index] |-> !sram_stale)
  else
    $error(
        "bank: MSHR %0d writes line %h into SRAM way %0d from a copy older than the way",
        index,
        p4_pass.line,
        sram_way_q
    );

  a_mram_copy_not_older :
  assert property (mram_from_copy && copy_valid[index] |-> !mram_stale)
  else
    $error(
        "bank: MSHR %0d writes line %h into MRAM way %0d from a copy older than the way",
        index,
        p4_pass.line,
        mram_full_way
    );

  c_scrub_copy_written :
  cover property ((sram_from_copy || mram_from_copy) && mshr[index].scrub);
  c_atomic_copy_written :
  cover property ((sram_from_copy || mram_from_copy) && mshr[index].opcode == REQ_ATOMIC);

  // STAMP UPDATES
  // The checks above read the stamps as they were before this cycle's writes.
  logic [MSHR_W-1:0] read_index;
  logic [MSHR_W-1:0] rsp_index;
  logic mshr_read;
  logic mshr_rsp;
  logic mshr_fill;
  logic cmd_load;

  assign read_index = mram_read_tag[MSHR_W-1:0];
  assign rsp_index = mram_rsp_tag[MSHR_W-1:0];
  assign mshr_read = mram_read && mram_read_tag[MRAM_TAG_W-1-:3] == 3'b110;
  assign mshr_rsp = mram_rsp_valid && mram_rsp_tag[MRAM_TAG_W-1-:3] == 3'b110;
  assign mshr_fill = fill_valid && fill_entry < RD_ENTRY_W'(MSHRS);
  assign cmd_load = (mshr_cmd.cmd == MSHR_CMD_ALLOC && (mshr_cmd.entry.has_data || mshr_cmd.load_sram))
      || (mshr_cmd.cmd == MSHR_CMD_SNOOP_DONE && mshr_cmd.data_valid)
      || (mshr_cmd.cmd == MSHR_CMD_PHASE && mshr_cmd.load_sram);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
      copy_valid <= '0;
      for (int s = 0; s < SETS; s++) begin
        for (int w = 0; w < NUM_WAYS; w++) way_stamp[s][w] <= '0;
      end
    end else begin
      now <= now + STAMP_W'(1);
      if (sram_write_q) way_stamp[sram_set_q][WAY_W'(sram_way_q)] <= now;
      if (p4_pass.valid && mram_write) way_stamp[set][mram_full_way] <= now;

      if (mshr_read) read_stamp[read_index] <= now;
      if (mshr_cmd.cmd == MSHR_CMD_ALLOC) copy_valid[mshr_cmd.index] <= 1'b0;
      if (cmd_load) begin
        copy_valid[mshr_cmd.index] <= 1'b1;
        copy_stamp[mshr_cmd.index] <= now;
      end
      if (mshr_rsp) begin
        copy_valid[rsp_index] <= 1'b1;
        copy_stamp[rsp_index] <= read_stamp[rsp_index];
      end
      if (mshr_fill) begin
        copy_valid[fill_entry[MSHR_W-1:0]] <= 1'b1;
        copy_stamp[fill_entry[MSHR_W-1:0]] <= now;
      end
    end
  end

endmodule
`endif
