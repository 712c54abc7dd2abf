// Assertions that no copy of a line is written into a way after the line or the way took newer data.
`ifndef SYNTHESIS
module bt_bank_copy_checker
  import bt_pkg::*;
  import bt_bank_pkg::*;
  import bt_migrate_pkg::*;
#(
    parameter int SETS = 1024,
    localparam int SET_W = $clog2(SETS),
    localparam int STAMP_W = 48,
    localparam int KEY_W = LINE_ADDR_W - 2,
    localparam int GEN_W = 8,
    localparam int SUB_W = $clog2(MRAM_SUBARRAYS),
    localparam int ROWS = SETS * MRAM_WAYS,
    localparam int ROW_W = $clog2(ROWS),
    localparam int SUB_ROW_W = $clog2(SETS / MRAM_SUBARRAYS * MRAM_WAYS),
    localparam int READ_TAGS = 1 << MRAM_TAG_W
) (
    input logic clk,
    input logic rst_n,

    // P0 pass, for the buffer copy it carries
    /* verilator lint_off UNUSEDSIGNAL */
    input pass_t p0_pass,
    /* verilator lint_on UNUSEDSIGNAL */

    // P4 pass, its SRAM and MRAM writes and its MSHR command
    /* verilator lint_off UNUSEDSIGNAL */
    input pass_t                         p4_pass,
    input mshr_cmd_t                     mshr_cmd,
    input mshr_t        [     MSHRS-1:0] mshr,
    input logic         [MRAM_TAG_W-1:0] mram_read_tag,
    input logic         [MRAM_TAG_W-1:0] mram_rsp_tag,
    input logic         [RD_ENTRY_W-1:0] fill_entry,
    input migrate_req_t                  migrate_request,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          p4_commit,
    input logic                          sram_write,
    input logic         [           1:0] sram_way,
    input logic                          mram_write,
    input logic         [MRAM_WAY_W-1:0] mram_way,
    input logic                          cold_write,
    input logic         [           1:0] migrate_result,

    // P5 pass, which takes the SRAM line read in P4
    /* verilator lint_off UNUSEDSIGNAL */
    input pass_t p5_pass,
    /* verilator lint_on UNUSEDSIGNAL */

    // MSHR buffer loads outside the pipeline, and the data every buffer load takes
    input logic              mram_read,
    input logic              mram_rsp_valid,
    input logic              fill_valid,
    input logic [LINE_W-1:0] fill_data,
    input logic [LINE_W-1:0] sram_line,

    // migration buffer taken by a request
    input logic migrate_alloc,
    input logic migrate_alloc_buffer,

    // MRAM controller ports
    input logic        [     SET_W-1:0] mram_read_set,
    input logic        [MRAM_WAY_W-1:0] mram_read_way,
    input logic        [    LINE_W-1:0] mram_rsp_data,
    input ecc_status_e                  mram_rsp_status,
    input logic                         mram_wr_valid,
    input logic        [     SET_W-1:0] mram_wr_set,
    input logic        [MRAM_WAY_W-1:0] mram_wr_way,
    input logic        [    LINE_W-1:0] mram_wr_data,
    input logic                         retire_valid,
    input logic                         retire_ready,
    input logic        [     SET_W-1:0] retire_set,
    input logic        [MRAM_WAY_W-1:0] retire_way,
    input logic        [    LINE_W-1:0] retire_data,

    // sub-array write commands
    input logic [MRAM_SUBARRAYS-1:0]                 array_write,
    input logic [MRAM_SUBARRAYS-1:0]                 array_restart,
    input logic [MRAM_SUBARRAYS-1:0][ SUB_ROW_W-1:0] array_row,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [MRAM_SUBARRAYS-1:0][MRAM_ROW_W-1:0] array_data
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Lines arrive whole, and only the bits above the bank bits are compared.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [KEY_W-1:0] key_of(input logic [LINE_ADDR_W-1:0] line);
    return line[LINE_ADDR_W-1:2];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [ROW_W-1:0] row_of(input logic [SET_W-1:0] row_set,
                                              input logic [MRAM_WAY_W-1:0] row_way);
    return ROW_W'(row_set) * ROW_W'(MRAM_WAYS) + ROW_W'(row_way);
  endfunction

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
  // The SRAM data RAM takes its enable, write and way from P4 registers, so the RAM and the
  // MRAM port both take a pass's write at the end of its P4.
  logic [SET_W-1:0] set;
  logic [MSHR_W-1:0] index;
  logic from_mshr;

  assign set = p4_pass.line[2+:SET_W];
  assign index = p4_pass.index[MSHR_W-1:0];
  assign from_mshr = p4_pass.valid && p4_commit && p4_pass.source == SOURCE_MSHR;

  // WRITE SOURCES
  // Core data and snoop answers are new data. An MSHR pass writes its buffer, a swap the hot
  // buffer into SRAM and the cold buffer into MRAM, and a demotion its cold buffer into MRAM.
  logic sram_way_write;
  logic mram_way_write;
  logic fresh;
  logic swap;
  logic demote;
  logic migrate_buffer;
  logic [KEY_W-1:0] sram_key;
  logic [KEY_W-1:0] mram_key;
  logic source_unknown  /*verilator public_flat_rd*/;

  assign sram_way_write = sram_write;
  assign mram_way_write = p4_pass.valid && mram_write;
  assign fresh = p4_pass.source == SOURCE_CORE || p4_pass.source == SOURCE_REPLAY
      || p4_pass.source == SOURCE_SNOOP_RSP;
  assign swap = p4_pass.source == SOURCE_MIGRATE && p4_pass.migrate.kind == 2'(STEP_SWAP);
  assign demote = p4_pass.source == SOURCE_MIGRATE && p4_pass.migrate.kind == 2'(STEP_DEMOTE);
  assign migrate_buffer = p4_pass.migrate.buffer;
  assign sram_key = key_of(p4_pass.line);
  assign mram_key = cold_write ? key_of(p4_pass.migrate.cold_line) : key_of(p4_pass.line);
  assign source_unknown = (sram_way_write && !(fresh || from_mshr || swap))
      || (mram_way_write && !(fresh || from_mshr || (swap && cold_write) || demote));

  a_write_source_known :
  assert property (!source_unknown)
  else
    $error(
        "bank: pass of source %0d writes line %h into a way with data of no known origin",
        p4_pass.source,
        p4_pass.line
    );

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
  assign sram_from_copy = from_mshr && sram_write;
  assign mram_from_copy = from_mshr && mram_write;
  // The stamps are compared outside the properties, because a property that indexes the array
  // makes the simulator sample the whole array every cycle.
  assign sram_stale = copy_stamp[index] < way_stamp[set][WAY_W'(sram_way)];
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
        sram_way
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

  // LINE VERSIONS
  // A write of a line into any way supersedes every other copy of that line taken before it.
  // A copy is taken when its buffer loads, or when its MRAM read is issued. The migration
  // buffers are followed the same way as the MSHRs.
  logic [MSHRS-1:0] mshr_superseded;
  logic [MIGRATE_BUFFERS-1:0] hot_superseded;
  logic [MIGRATE_BUFFERS-1:0] cold_superseded;
  logic [MIGRATE_BUFFERS-1:0] hot_copy;
  logic [MIGRATE_BUFFERS-1:0] cold_copy;
  logic [MIGRATE_BUFFERS-1:0] hot_follow;
  logic [MIGRATE_BUFFERS-1:0] cold_follow;
  logic [MIGRATE_BUFFERS-1:0][KEY_W-1:0] hot_key;
  logic [MIGRATE_BUFFERS-1:0][KEY_W-1:0] cold_key;
  logic [MSHRS-1:0] mshr_hit;
  logic [MIGRATE_BUFFERS-1:0] hot_hit;
  logic [MIGRATE_BUFFERS-1:0] cold_hit;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      mshr_hit[m] = mshr[m].valid && !(from_mshr && index == MSHR_W'(m))
          && ((sram_way_write && key_of(mshr[m].line) == sram_key) ||
          (mram_way_write && key_of(mshr[m].line) == mram_key));
    end
    for (int b = 0; b < MIGRATE_BUFFERS; b++) begin
      hot_hit[b] = hot_follow[b] && sram_way_write && hot_key[b] == sram_key
          && !(swap && migrate_buffer == 1'(b));
      hot_hit[b] = hot_hit[b] || (hot_follow[b] && mram_way_write && hot_key[b] == mram_key);
      cold_hit[b] = cold_follow[b] && mram_way_write && cold_key[b] == mram_key
          && !((swap || demote) && migrate_buffer == 1'(b));
      cold_hit[b] = cold_hit[b] || (cold_follow[b] && sram_way_write && cold_key[b] == sram_key);
    end
  end

  // BUFFER GENERATIONS
  // Each load of a buffer advances its generation. A pass takes its buffer's line in P0, so
  // the generation it saw there travels with it to the write in P4.
  logic [MSHRS-1:0][GEN_W-1:0] mshr_generation;
  logic [MIGRATE_BUFFERS-1:0][GEN_W-1:0] hot_generation;
  logic [MIGRATE_BUFFERS-1:0][GEN_W-1:0] cold_generation;
  logic [GEN_W-1:0] p0_generation;
  logic [3:0][GEN_W-1:0] pass_generation;  // P1 to P4

  always_comb begin
    p0_generation = '0;
    if (p0_pass.source == SOURCE_MSHR) begin
      p0_generation = mshr_generation[p0_pass.index[MSHR_W-1:0]];
    end else if (p0_pass.source == SOURCE_MIGRATE) begin
      p0_generation = p0_pass.migrate.kind == 2'(STEP_SWAP)
          ? hot_generation[p0_pass.migrate.buffer] : cold_generation[p0_pass.migrate.buffer];
    end
  end

  always_ff @(posedge clk) begin
    pass_generation[0] <= p0_generation;
    for (int stage = 1; stage < 4; stage++) pass_generation[stage] <= pass_generation[stage-1];
  end

  // BUFFER CONTENTS
  // The checker keeps its own copy of the line each buffer took, so a write that carries any
  // other data, an older line left in the buffer among them, fails. An atomic writes the ALU
  // result and is left out.
  logic [MSHRS-1:0][LINE_W-1:0] mshr_line;
  logic [MIGRATE_BUFFERS-1:0][LINE_W-1:0] hot_line;
  logic [MIGRATE_BUFFERS-1:0][LINE_W-1:0] cold_line;

  // CHECKS OF A WRITE FROM A COPY
  logic copy_missing  /*verilator public_flat_rd*/;
  logic copy_superseded  /*verilator public_flat_rd*/;
  logic pass_copy_old  /*verilator public_flat_rd*/;
  logic copy_data_wrong  /*verilator public_flat_rd*/;
  logic mshr_data_checked;

  assign mshr_data_checked = from_mshr && mshr[index].opcode != REQ_ATOMIC;

  always_comb begin
    copy_missing = 1'b0;
    copy_superseded = 1'b0;
    pass_copy_old = 1'b0;
    copy_data_wrong = 1'b0;
    if (from_mshr && (sram_way_write || mram_way_write)) begin
      copy_superseded = mshr_superseded[index];
      pass_copy_old = pass_generation[3] != mshr_generation[index];
      copy_data_wrong = mshr_data_checked && copy_valid[index]
          && ((sram_way_write && p4_pass.data != mshr_line[index])
              || (mram_way_write && mram_wr_data != mshr_line[index]));
    end
    if (swap && sram_way_write) begin
      copy_missing = !hot_copy[migrate_buffer];
      copy_superseded = hot_superseded[migrate_buffer];
      pass_copy_old = pass_generation[3] != hot_generation[migrate_buffer];
      copy_data_wrong = hot_copy[migrate_buffer] && p4_pass.data != hot_line[migrate_buffer];
    end
    if (swap && mram_way_write) begin
      copy_missing = copy_missing || !cold_copy[migrate_buffer];
      copy_superseded = copy_superseded || cold_superseded[migrate_buffer];
      copy_data_wrong = copy_data_wrong
          || (cold_copy[migrate_buffer] && mram_wr_data != cold_line[migrate_buffer]);
    end
    if (demote && mram_way_write) begin
      copy_missing = !cold_copy[migrate_buffer];
      copy_superseded = cold_superseded[migrate_buffer];
      pass_copy_old = pass_generation[3] != cold_generation[migrate_buffer];
      copy_data_wrong = cold_copy[migrate_buffer] && mram_wr_data != cold_line[migrate_buffer];
    end
  end

  a_copy_data :
  assert property (!copy_data_wrong)
  else
    $error(
        "bank: pass of source %0d writes line %h with data other than its buffer took",
        p4_pass.source,
        p4_pass.line
    );

  a_migrate_copy_known :
  assert property (!copy_missing)
  else
    $error(
        "bank: migration step writes line %h from buffer %0d, which holds no copy",
        p4_pass.line,
        migrate_buffer
    );

  a_copy_not_superseded :
  assert property (!copy_superseded)
  else
    $error(
        "bank: pass of source %0d writes line %h from a copy that a later write of the line superseded",
        p4_pass.source,
        p4_pass.line
    );

  a_pass_copy_current :
  assert property (!pass_copy_old)
  else
    $error(
        "bank: pass of source %0d writes line %h from a buffer that loaded again after P0",
        p4_pass.source,
        p4_pass.line
    );

  c_migrate_copy_written :
  cover property (swap && sram_way_write);

  // STAMP AND VERSION UPDATES
  // The checks above read the stamps as they were before this cycle's writes. A buffer that
  // loads in the cycle of a write of its line takes the new version.
  //
  // An SRAM line is read at the end of P4 and taken in P5, so its copy dates from P4, and a
  // write of the line in the P5 cycle supersedes it. The buffer counts as loaded in P5.
  logic [MSHR_W-1:0] read_index;
  logic [MSHR_W-1:0] rsp_index;
  logic mshr_read;
  logic mshr_rsp;
  logic mshr_fill;
  logic cmd_load;
  logic sram_load;
  logic hot_read;
  logic hot_rsp;
  logic cold_read_done;
  logic p5_sram_load;
  logic [MSHR_W-1:0] p5_sram_index;
  logic [STAMP_W-1:0] p5_sram_stamp;
  /* verilator lint_off UNUSEDSIGNAL */
  migrate_req_t p5_request;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] p5_result;
  logic [KEY_W-1:0] p5_cold_key;
  logic p5_cold_written;
  logic [MIGRATE_BUFFERS-1:0] p5_cold_load;

  assign read_index = mram_read_tag[MSHR_W-1:0];
  assign rsp_index = mram_rsp_tag[MSHR_W-1:0];
  assign mshr_read = mram_read && mram_read_tag[MRAM_TAG_W-1-:3] == 3'b110;
  assign mshr_rsp = mram_rsp_valid && mram_rsp_tag[MRAM_TAG_W-1-:3] == 3'b110;
  assign mshr_fill = fill_valid && fill_entry < RD_ENTRY_W'(MSHRS);
  assign cmd_load = (mshr_cmd.cmd == MSHR_CMD_ALLOC && mshr_cmd.entry.has_data)
      || (mshr_cmd.cmd == MSHR_CMD_SNOOP_DONE && mshr_cmd.data_valid);
  assign sram_load = (mshr_cmd.cmd == MSHR_CMD_ALLOC || mshr_cmd.cmd == MSHR_CMD_PHASE)
      && mshr_cmd.load_sram;
  assign hot_read = mram_read && mram_read_tag[MRAM_TAG_W-1-:3] == 3'b101;
  assign hot_rsp = mram_rsp_valid && mram_rsp_tag[MRAM_TAG_W-1-:3] == 3'b101;

  // P5 copies of the command, request and result that take the SRAM line
  always_ff @(posedge clk) begin
    if (!rst_n) p5_sram_load <= 1'b0;
    else p5_sram_load <= sram_load;
    p5_sram_index <= mshr_cmd.index;
    p5_sram_stamp <= now;
    p5_request <= migrate_request;
    p5_result <= migrate_result;
  end

  assign cold_read_done = p5_pass.valid && p5_pass.source == SOURCE_MIGRATE
      && p5_pass.migrate.kind == 2'(STEP_READ) && p5_result == 2'(RESULT_DONE)
      && p5_pass.migrate.cold_valid;

  always_comb begin
    p5_cold_load = '0;
    p5_cold_key  = key_of(p5_request.cold_line);
    if (migrate_alloc && p5_request.demote) p5_cold_load[migrate_alloc_buffer] = 1'b1;
    if (cold_read_done) begin
      p5_cold_load[p5_pass.migrate.buffer] = 1'b1;
      p5_cold_key = key_of(p5_pass.migrate.cold_line);
    end
  end

  assign p5_cold_written = (sram_way_write && sram_key == p5_cold_key)
      || (mram_way_write && mram_key == p5_cold_key);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
      copy_valid <= '0;
      mshr_superseded <= '0;
      hot_superseded <= '0;
      cold_superseded <= '0;
      hot_copy <= '0;
      cold_copy <= '0;
      hot_follow <= '0;
      cold_follow <= '0;
      mshr_generation <= '0;
      hot_generation <= '0;
      cold_generation <= '0;
      for (int s = 0; s < SETS; s++) begin
        for (int w = 0; w < NUM_WAYS; w++) way_stamp[s][w] <= '0;
      end
    end else begin
      now <= now + STAMP_W'(1);
      if (sram_write) way_stamp[set][WAY_W'(sram_way)] <= now;
      if (p4_pass.valid && mram_write) way_stamp[set][mram_full_way] <= now;

      mshr_superseded <= mshr_superseded | mshr_hit;
      hot_superseded  <= hot_superseded | hot_hit;
      cold_superseded <= cold_superseded | cold_hit;

      // MSHR loads, in the buffer's own order
      if (mshr_fill) mshr_line[fill_entry[MSHR_W-1:0]] <= fill_data;
      if (mshr_rsp) mshr_line[rsp_index] <= mram_rsp_data;
      if ((mshr_cmd.cmd == MSHR_CMD_ALLOC && mshr_cmd.entry.has_data)
          || (mshr_cmd.cmd == MSHR_CMD_SNOOP_DONE && mshr_cmd.data_valid)) begin
        mshr_line[mshr_cmd.index] <= p4_pass.data;
      end
      if (p5_sram_load) mshr_line[p5_sram_index] <= sram_line;

      if (mshr_read) begin
        read_stamp[read_index] <= now;
        mshr_superseded[read_index] <= 1'b0;
      end
      if (mshr_cmd.cmd == MSHR_CMD_ALLOC) begin
        copy_valid[mshr_cmd.index] <= 1'b0;
        mshr_superseded[mshr_cmd.index] <= 1'b0;
      end
      if (cmd_load) begin
        copy_valid[mshr_cmd.index] <= 1'b1;
        copy_stamp[mshr_cmd.index] <= now;
        mshr_superseded[mshr_cmd.index] <= 1'b0;
        mshr_generation[mshr_cmd.index] <= mshr_generation[mshr_cmd.index] + GEN_W'(1);
      end
      if (sram_load) mshr_superseded[mshr_cmd.index] <= 1'b0;
      if (p5_sram_load) begin
        copy_valid[p5_sram_index] <= 1'b1;
        copy_stamp[p5_sram_index] <= p5_sram_stamp;
        mshr_generation[p5_sram_index] <= mshr_generation[p5_sram_index] + GEN_W'(1);
      end
      if (mshr_rsp) begin
        copy_valid[rsp_index] <= 1'b1;
        copy_stamp[rsp_index] <= read_stamp[rsp_index];
        mshr_generation[rsp_index] <= mshr_generation[rsp_index] + GEN_W'(1);
      end
      if (mshr_fill) begin
        copy_valid[fill_entry[MSHR_W-1:0]] <= 1'b1;
        copy_stamp[fill_entry[MSHR_W-1:0]] <= now;
        mshr_generation[fill_entry[MSHR_W-1:0]] <=
            mshr_generation[fill_entry[MSHR_W-1:0]] + GEN_W'(1);
      end

      // migration buffer loads, all in P5
      if (migrate_alloc) begin
        hot_copy[migrate_alloc_buffer] <= 1'b0;
        hot_follow[migrate_alloc_buffer] <= 1'b0;
        cold_copy[migrate_alloc_buffer] <= 1'b0;
        cold_follow[migrate_alloc_buffer] <= 1'b0;
      end
      for (int b = 0; b < MIGRATE_BUFFERS; b++) begin
        if (p5_cold_load[b]) begin
          cold_copy[b] <= 1'b1;
          cold_follow[b] <= 1'b1;
          cold_key[b] <= p5_cold_key;
          cold_line[b] <= sram_line;
          cold_superseded[b] <= p5_cold_written;
          cold_generation[b] <= cold_generation[b] + GEN_W'(1);
        end
      end
      if (hot_read) begin
        hot_follow[mram_read_tag[0]] <= 1'b1;
        hot_key[mram_read_tag[0]] <= key_of(p4_pass.line);
        hot_superseded[mram_read_tag[0]] <= 1'b0;
      end
      if (hot_rsp) begin
        hot_copy[mram_rsp_tag[0]] <= 1'b1;
        hot_line[mram_rsp_tag[0]] <= mram_rsp_data;
        hot_generation[mram_rsp_tag[0]] <= hot_generation[mram_rsp_tag[0]] + GEN_W'(1);
      end
    end
  end

  // MRAM ROWS
  // The checker keeps the latest line the bank sent for every MRAM row, as the controller's
  // accept stage takes it one cycle after the port. A read returns the row as it was when
  // the read was accepted, an array write must carry the latest line unless a newer one has
  // marked it for a restart, and a retirement hands over the latest line.
  logic [LINE_W-1:0] row_data[ROWS];
  logic row_known[ROWS];
  logic accept_valid;
  logic [ROW_W-1:0] accept_row;
  logic [LINE_W-1:0] accept_data;
  logic [LINE_W-1:0] read_expect[READ_TAGS];
  logic read_known[READ_TAGS];
  logic [ROW_W-1:0] read_row;
  logic read_row_known;
  logic [LINE_W-1:0] read_row_data;
  logic [ROW_W-1:0] retire_row;
  logic retire_row_known;
  logic [LINE_W-1:0] retire_row_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_valid <= 1'b0;
      for (int r = 0; r < ROWS; r++) row_known[r] <= 1'b0;
      for (int t = 0; t < READ_TAGS; t++) read_known[t] <= 1'b0;
    end else begin
      accept_valid <= mram_wr_valid;
      if (accept_valid) begin
        row_data[accept_row]  <= accept_data;
        row_known[accept_row] <= 1'b1;
      end
      if (mram_read) begin
        read_known[mram_read_tag]  <= read_row_known;
        read_expect[mram_read_tag] <= read_row_data;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mram_wr_valid) begin
      accept_row  <= row_of(mram_wr_set, mram_wr_way);
      accept_data <= mram_wr_data;
    end
  end

  // latest line of a row, with the write in the accept stage

  assign read_row   = row_of(mram_read_set, mram_read_way);
  assign retire_row = row_of(retire_set, retire_way);

  always_comb begin
    read_row_known = row_known[read_row];
    read_row_data  = row_data[read_row];
    if (accept_valid && accept_row == read_row) begin
      read_row_known = 1'b1;
      read_row_data  = accept_data;
    end
    retire_row_known = row_known[retire_row];
    retire_row_data  = row_data[retire_row];
    if (accept_valid && accept_row == retire_row) begin
      retire_row_known = 1'b1;
      retire_row_data  = accept_data;
    end
  end

  logic read_old  /*verilator public_flat_rd*/;
  logic retire_old  /*verilator public_flat_rd*/;
  logic array_old  /*verilator public_flat_rd*/;
  logic [SUB_W-1:0] array_sub;

  assign read_old = mram_rsp_valid && mram_rsp_status != ECC_UNCORRECTABLE
      && read_known[mram_rsp_tag] && mram_rsp_data != read_expect[mram_rsp_tag];
  assign retire_old = retire_valid && retire_ready && retire_row_known
      && retire_data != retire_row_data;

  always_comb begin
    array_old = 1'b0;
    array_sub = '0;
    for (int s = 0; s < MRAM_SUBARRAYS; s++) begin
      logic [ROW_W-1:0] row;
      row = ROW_W'(array_row[s] / SUB_ROW_W'(MRAM_WAYS)) * ROW_W'(MRAM_SUBARRAYS * MRAM_WAYS)
          + ROW_W'(s * MRAM_WAYS) + ROW_W'(array_row[s] % SUB_ROW_W'(MRAM_WAYS));
      if (array_write[s] && !array_restart[s] && !(accept_valid && accept_row == row)
          && row_known[row] && array_data[s][LINE_W-1:0] != row_data[row]) begin
        array_old = 1'b1;
        array_sub = SUB_W'(s);
      end
    end
  end

  a_mram_read_current :
  assert property (!read_old)
  else
    $error(
        "bank: MRAM read with tag %h returns a line other than the row held at its issue",
        mram_rsp_tag
    );

  a_mram_retire_current :
  assert property (!retire_old)
  else
    $error(
        "bank: retirement of MRAM set %h way %0d hands over a line older than the row",
        retire_set,
        retire_way
    );

  a_mram_array_current :
  assert property (!array_old)
  else
    $error("bank: MRAM sub-array %0d writes a line older than its row's latest write", array_sub);

endmodule
`endif
