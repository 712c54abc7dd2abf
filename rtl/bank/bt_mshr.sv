// Miss status holding registers, eviction entries and the awaiting-write-response list of one bank.
module bt_mshr
  import bt_pkg::*;
  import bt_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // P4 commands
    input mshr_cmd_t                 cmd,
    input logic         [LINE_W-1:0] cmd_data,
    input evict_alloc_t              evict_alloc,
    input logic         [LINE_W-1:0] evict_data,

    // P5 SRAM line of the P4 pass, for its MSHR or eviction entry
    input logic [LINE_W-1:0] sram_data,
    input logic              sram_poison,
    input logic              sram_corrected,

    // MRAM read data for eviction entries and MSHRs
    input logic               mram_valid,
    input logic [EVICT_W-1:0] mram_index,
    input logic               mram_mshr_valid,
    input logic [ MSHR_W-1:0] mram_mshr_index,
    input logic [ LINE_W-1:0] mram_data,
    input logic               mram_poison,
    input logic               mram_corrected,

    // refetch entry
    input  logic                   refetch_read,
    input  logic [LINE_ADDR_W-1:0] refetch_line,
    output logic                   refetch_issued,

    // memory
    bt_mem_if.bank mem_if,

    // state
    output mshr_t [        MSHRS-1:0]                  entry,
    output logic  [        MSHRS-1:0][     LINE_W-1:0] buffer,
    output logic  [EVICT_ENTRIES-1:0]                  evict_valid,
    output logic  [EVICT_ENTRIES-1:0][LINE_ADDR_W-1:0] evict_line,
    output logic  [EVICT_ENTRIES-1:0][WRITE_SEQ_W-1:0] evict_seq,
    output logic  [  AWR_ENTRIES-1:0]                  await_valid,
    output logic  [  AWR_ENTRIES-1:0][LINE_ADDR_W-1:0] await_line,
    output logic  [  AWR_ENTRIES-1:0][WRITE_SEQ_W-1:0] await_seq,
    output logic  [        EVICT_W:0]                  evict_free_count,
    output logic  [      EVICT_W-1:0]                  evict_next_index,
    output logic  [  WRITE_SEQ_W-1:0]                  next_write_seq,
    output logic  [  WRITE_SEQ_W-1:0]                  write_done_count,

    // releases
    output logic [MSHRS-1:0] mshr_freed,
    output logic             evict_freed,

    // a memory read issued for a request that is not only prefetches
    output logic demand_read
);

  localparam int AWR_W = $clog2(AWR_ENTRIES);

  // SRAM LINE LOADS
  // The line read by the P4 pass arrives in P5, so the command's MSHR is kept for a cycle. No
  // other pass of the set is in the pipeline by then, so nothing reads the MSHR before it.
  logic load_valid;
  logic [MSHR_W-1:0] load_index;

  always_ff @(posedge clk) begin
    if (!rst_n) load_valid <= 1'b0;
    else load_valid <= (cmd.cmd == MSHR_CMD_PHASE || cmd.cmd == MSHR_CMD_ALLOC) && cmd.load_sram;
  end

  always_ff @(posedge clk) load_index <= cmd.index;

  // MSHR COMMANDS
  logic [MSHRS-1:0] fill_hit;
  logic read_valid;
  logic [MSHR_W-1:0] read_index;
  logic read_candidate_valid;
  logic [MSHR_W-1:0] read_candidate;
  logic read_hazard;
  logic read_refetch;
  logic refetch_hazard;

  always_comb begin
    mshr_freed = '0;
    if (cmd.cmd == MSHR_CMD_FREE) mshr_freed[cmd.index] = 1'b1;
    fill_hit = '0;
    if (mem_if.fill_valid && mem_if.fill_entry < RD_ENTRY_W'(MSHRS)) begin
      fill_hit[mem_if.fill_entry[MSHR_W-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int m = 0; m < MSHRS; m++) entry[m] <= '0;
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        if (entry[m].valid && entry[m].phase == MSHR_DRAIN && (!entry[m].write_wait || write_done(
                entry[m].write_seq, write_done_count
            ))) begin
          entry[m].phase <= MSHR_ACK;
        end
        if (fill_hit[m] && entry[m].valid && entry[m].phase == MSHR_FETCH) begin
          entry[m].phase <= MSHR_READY;
          entry[m].has_data <= 1'b1;
          entry[m].poison <= mem_if.fill_error;
        end
        if (mram_mshr_valid && mram_mshr_index == MSHR_W'(m)) begin
          entry[m].phase <= MSHR_READY;
          entry[m].has_data <= 1'b1;
          entry[m].poison <= entry[m].poison || mram_poison;
          entry[m].corrected <= mram_corrected;
        end
      end
      if (read_valid && !read_refetch && mem_if.rd_ready) entry[read_index].phase <= MSHR_FETCH;
      if (load_valid) begin
        entry[load_index].has_data  <= 1'b1;
        entry[load_index].poison    <= entry[load_index].poison || sram_poison;
        entry[load_index].corrected <= sram_corrected;
      end

      case (cmd.cmd)
        MSHR_CMD_ALLOC: entry[cmd.index] <= cmd.entry;
        MSHR_CMD_FREE: entry[cmd.index].valid <= 1'b0;
        MSHR_CMD_MERGE: begin
          entry[cmd.index].target[cmd.core] <= 1'b1;
          entry[cmd.index].target_id[cmd.core] <= cmd.id;
          entry[cmd.index].target_prefetch[cmd.core] <= cmd.prefetch;
        end
        MSHR_CMD_SNOOP_DONE: begin
          entry[cmd.index].snoop_pending[cmd.core] <= 1'b0;
          entry[cmd.index].phase <= cmd.phase;
          if (cmd.data_valid) begin
            entry[cmd.index].has_data <= 1'b1;
            entry[cmd.index].poison   <= cmd.poison;
          end
          if (cmd.write_wait) begin
            entry[cmd.index].write_wait <= 1'b1;
            entry[cmd.index].write_seq  <= cmd.write_seq;
          end
        end
        MSHR_CMD_PHASE: begin
          entry[cmd.index].phase <= cmd.phase;
          // A read of the L2 copy starts from the way's poison bit, and the line's check adds
          // its own flag when the line arrives.
          if (cmd.phase != MSHR_DRAIN) entry[cmd.index].poison <= cmd.poison;
          if (cmd.write_wait) begin
            entry[cmd.index].write_wait <= 1'b1;
            entry[cmd.index].write_seq  <= cmd.write_seq;
          end
        end
        MSHR_CMD_SUPERSEDE: entry[cmd.index].superseded <= 1'b1;
        MSHR_CMD_NONE: ;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    for (int m = 0; m < MSHRS; m++) begin
      if (fill_hit[m]) buffer[m] <= mem_if.fill_data;
    end
    if (mram_mshr_valid) buffer[mram_mshr_index] <= mram_data;
    if ((cmd.cmd == MSHR_CMD_ALLOC && cmd.entry.has_data)
        || (cmd.cmd == MSHR_CMD_SNOOP_DONE && cmd.data_valid)) begin
      buffer[cmd.index] <= cmd_data;
    end
    if (load_valid) buffer[load_index] <= sram_data;
  end

  // MEMORY READS
  // The line is checked against the eviction entries and the awaiting list once more when
  // the read is chosen, because a write of it may have been queued since the miss. The
  // refetch entry reads ahead of the MSHRs under the same check.

  always_comb begin
    refetch_hazard = 1'b0;
    for (int e = 0; e < EVICT_ENTRIES; e++) begin
      if (evict_valid[e] && evict_line[e] == refetch_line) refetch_hazard = 1'b1;
    end
    for (int a = 0; a < AWR_ENTRIES; a++) begin
      if (await_valid[a] && await_line[a] == refetch_line) refetch_hazard = 1'b1;
    end
  end

  always_comb begin
    read_candidate_valid = 1'b0;
    read_candidate = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (entry[m].valid && entry[m].phase == MSHR_READ) begin
        read_candidate_valid = 1'b1;
        read_candidate = MSHR_W'(m);
      end
    end
    read_hazard = 1'b0;
    for (int e = 0; e < EVICT_ENTRIES; e++) begin
      if (evict_valid[e] && evict_line[e] == entry[read_candidate].line) read_hazard = 1'b1;
    end
    for (int a = 0; a < AWR_ENTRIES; a++) begin
      if (await_valid[a] && await_line[a] == entry[read_candidate].line) read_hazard = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid   <= 1'b0;
      read_refetch <= 1'b0;
      read_index   <= '0;
    end else if (read_valid) begin
      if (mem_if.rd_ready) read_valid <= 1'b0;
    end else if (refetch_read && !refetch_hazard) begin
      read_valid   <= 1'b1;
      read_refetch <= 1'b1;
    end else if (read_candidate_valid && !read_hazard) begin
      read_valid   <= 1'b1;
      read_refetch <= 1'b0;
      read_index   <= read_candidate;
    end
  end

  assign refetch_issued = read_valid && read_refetch && mem_if.rd_ready;
  assign demand_read = read_valid && !read_refetch && mem_if.rd_ready
      && (entry[read_index].target & ~entry[read_index].target_prefetch) != '0;
  assign mem_if.rd_valid = read_valid;
  assign mem_if.rd_line = read_refetch ? refetch_line : entry[read_index].line;
  assign mem_if.rd_entry = read_refetch ? RD_ENTRY_W'(REFETCH_ENTRY) : RD_ENTRY_W'(read_index);

  // EVICTION ENTRIES
  logic [EVICT_ENTRIES-1:0][LINE_W-1:0] evict_buffer;
  logic [EVICT_ENTRIES-1:0] evict_poison;
  logic [EVICT_ENTRIES-1:0] evict_ready;
  logic [EVICT_W-1:0] evict_read_ptr;
  logic [EVICT_W-1:0] evict_write_ptr;
  logic [EVICT_W:0] evict_count;
  logic [WRITE_SEQ_W-1:0] alloc_count;
  logic [AWR_W-1:0] await_read_ptr;
  logic [AWR_W-1:0] await_write_ptr;
  logic [AWR_W:0] await_count;
  logic write_take;
  logic evict_sram;
  logic [EVICT_W-1:0] evict_sram_index;

  assign evict_free_count = (EVICT_W + 1)'(EVICT_ENTRIES) - evict_count;
  assign evict_next_index = evict_write_ptr + EVICT_W'(evict_alloc.valid);
  assign next_write_seq = alloc_count + WRITE_SEQ_W'(evict_alloc.valid);

  assign mem_if.wr_valid = (evict_count != '0) && evict_ready[evict_read_ptr]
      && (await_count != (AWR_W + 1)'(AWR_ENTRIES));
  assign mem_if.wr_line = evict_line[evict_read_ptr];
  assign mem_if.wr_data = evict_buffer[evict_read_ptr];
  assign mem_if.wr_poison = evict_poison[evict_read_ptr];
  assign write_take = mem_if.wr_valid && mem_if.wr_ready;
  assign evict_freed = write_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evict_valid <= '0;
      evict_ready <= '0;
      evict_sram <= 1'b0;
      evict_read_ptr <= '0;
      evict_write_ptr <= '0;
      evict_count <= '0;
      alloc_count <= '0;
      await_valid <= '0;
      await_read_ptr <= '0;
      await_write_ptr <= '0;
      await_count <= '0;
      write_done_count <= '0;
    end else begin
      evict_sram <= evict_alloc.valid && evict_alloc.source == DATA_SRAM;
      if (evict_sram) evict_ready[evict_sram_index] <= 1'b1;
      if (evict_alloc.valid) begin
        evict_valid[evict_write_ptr] <= 1'b1;
        evict_ready[evict_write_ptr] <= evict_alloc.source == DATA_NONE;
        evict_write_ptr <= evict_write_ptr + EVICT_W'(1);
        alloc_count <= alloc_count + WRITE_SEQ_W'(1);
      end
      if (mram_valid) evict_ready[mram_index] <= 1'b1;
      if (write_take) begin
        evict_valid[evict_read_ptr] <= 1'b0;
        evict_ready[evict_read_ptr] <= 1'b0;
        evict_read_ptr <= evict_read_ptr + EVICT_W'(1);
        await_valid[await_write_ptr] <= 1'b1;
        await_write_ptr <= await_write_ptr + AWR_W'(1);
      end
      evict_count <= evict_count + (EVICT_W + 1)'(evict_alloc.valid) - (EVICT_W + 1)'(write_take);
      if (mem_if.wr_done) begin
        await_valid[await_read_ptr] <= 1'b0;
        await_read_ptr <= await_read_ptr + AWR_W'(1);
        write_done_count <= write_done_count + WRITE_SEQ_W'(1);
      end
      await_count <= await_count + (AWR_W + 1)'(write_take) - (AWR_W + 1)'(mem_if.wr_done);
    end
  end

  // An SRAM line reaches its entry in P5 and adds its own poison.
  always_ff @(posedge clk) begin
    evict_sram_index <= evict_write_ptr;
    if (evict_sram) begin
      evict_buffer[evict_sram_index] <= sram_data;
      evict_poison[evict_sram_index] <= evict_poison[evict_sram_index] || sram_poison;
    end
    if (evict_alloc.valid) begin
      evict_line[evict_write_ptr] <= evict_alloc.line;
      evict_seq[evict_write_ptr] <= alloc_count;
      evict_buffer[evict_write_ptr] <= evict_data;
      evict_poison[evict_write_ptr] <= evict_alloc.poison;
    end
    if (mram_valid) begin
      evict_buffer[mram_index] <= mram_data;
      evict_poison[mram_index] <= evict_poison[mram_index] || mram_poison;
    end
    if (write_take) begin
      await_line[await_write_ptr] <= evict_line[evict_read_ptr];
      await_seq[await_write_ptr]  <= evict_seq[evict_read_ptr];
    end
  end

endmodule
