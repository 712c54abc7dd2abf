// Line memory behind bt_mem_if with random latency, out-of-order fills and in-order write responses.
module tb_bank_memory
  import bt_pkg::*;
  import tb_bank_pkg::*;
#(
    parameter int BANK = 0
) (
    input logic clk,
    input logic rst_n,
    bt_mem_if.axi mem_if
);

  typedef struct {
    line_t           line;
    int unsigned     entry;
    longint unsigned due;
    data_t           data;
    bit              error;
  } read_t;

  typedef struct {
    line_t           line;
    longint unsigned due;
  } write_t;

  read_t       reads      [$];
  write_t      writes     [$];
  int unsigned writes_open[line_t];  // taken and without wr_done
  bit          entry_busy [16];

  logic                   rd_valid_last;
  logic                   rd_ready_last;
  logic [LINE_ADDR_W-1:0] rd_line_last;
  logic [ RD_ENTRY_W-1:0] rd_entry_last;
  logic                   wr_valid_last;
  logic                   wr_ready_last;
  logic [LINE_ADDR_W-1:0] wr_line_last;
  logic [     LINE_W-1:0] wr_data_last;

  function automatic void abandon();
    reads.delete();
    writes.delete();
    writes_open.delete();
    foreach (entry_busy[i]) entry_busy[i] = 0;
    hold_active = 0;
  endfunction

  // SAMPLE HANDSHAKES
  always @(posedge clk) begin
    if (!rst_n) begin
      abandon();
      rd_valid_last <= 0;
      wr_valid_last <= 0;
    end else begin
      // Payloads must hold while valid waits for ready.
      if (rd_valid_last && !rd_ready_last &&
          (!mem_if.rd_valid || mem_if.rd_line != rd_line_last || mem_if.rd_entry != rd_entry_last))
        fail($sformatf("rd_valid or its payload changed while waiting for rd_ready (line %h)",
                       rd_line_last));
      if (wr_valid_last && !wr_ready_last &&
          (!mem_if.wr_valid || mem_if.wr_line != wr_line_last || mem_if.wr_data != wr_data_last))
        fail($sformatf("wr_valid or its payload changed while waiting for wr_ready (line %h)",
                       wr_line_last));
      rd_valid_last <= mem_if.rd_valid;
      rd_ready_last <= mem_if.rd_ready;
      rd_line_last  <= mem_if.rd_line;
      rd_entry_last <= mem_if.rd_entry;
      wr_valid_last <= mem_if.wr_valid;
      wr_ready_last <= mem_if.wr_ready;
      wr_line_last  <= mem_if.wr_line;
      wr_data_last  <= mem_if.wr_data;

      if (mem_if.rd_valid && mem_if.rd_ready) begin
        read_t read;
        if (int'(bank_of({mem_if.rd_line, 6'b0})) != BANK)
          fail($sformatf("memory read of line %h, which belongs to bank %0d", mem_if.rd_line,
                         bank_of({mem_if.rd_line, 6'b0})));
        if (int'(mem_if.rd_entry) > REFETCH_ENTRY)
          fail($sformatf("memory read with entry %0d", mem_if.rd_entry));
        if (entry_busy[mem_if.rd_entry])
          fail($sformatf("memory read entry %0d reused before its fill (line %h)", mem_if.rd_entry,
                         mem_if.rd_line));
        if (writes_open.exists(mem_if.rd_line) && writes_open[mem_if.rd_line] != 0)
          fail($sformatf("memory read of line %h while a write of it has no wr_done", mem_if.rd_line));
        read.line = mem_if.rd_line;
        read.entry = int'(mem_if.rd_entry);
        read.due = cycle + 64'(between(fill_latency_min, fill_latency_max));
        read.data = memory_line(mem_if.rd_line);
        read.error = fill_error_armed && fill_error_line == mem_if.rd_line;
        reads.push_back(read);
        trace(read.line, $sformatf("memory read entry %0d", read.entry));
        entry_busy[mem_if.rd_entry] = 1;
        reads_of[mem_if.rd_line] = reads_of.exists(mem_if.rd_line) ? reads_of[mem_if.rd_line] + 1 : 1;
        total_reads++;
      end

      if (mem_if.wr_valid && mem_if.wr_ready) begin
        write_t write;
        if (int'(bank_of({mem_if.wr_line, 6'b0})) != BANK)
          fail($sformatf("memory write of line %h, which belongs to bank %0d", mem_if.wr_line,
                         bank_of({mem_if.wr_line, 6'b0})));
        memory[mem_if.wr_line] = mem_if.wr_data;
        trace(mem_if.wr_line, $sformatf("memory write data %h", mem_if.wr_data[63:0]));
        write.line = mem_if.wr_line;
        write.due = cycle + 64'(between(done_latency_min, done_latency_max));
        writes.push_back(write);
        writes_open[mem_if.wr_line] =
            writes_open.exists(mem_if.wr_line) ? writes_open[mem_if.wr_line] + 1 : 1;
        writes_of[mem_if.wr_line] =
            writes_of.exists(mem_if.wr_line) ? writes_of[mem_if.wr_line] + 1 : 1;
        total_writes++;
        if (hold_armed && mem_if.wr_line == hold_line) begin
          hold_armed = 0;
          hold_active = 1;
          hold_taken_cycle = cycle;
        end
      end
    end
  end

  // DRIVE
  // Fills and write responses are driven at the falling edge and counted as delivered there,
  // because neither can be stalled.
  always @(negedge clk) begin
    mem_if.fill_valid = 0;
    mem_if.fill_entry = '0;
    mem_if.fill_data  = '0;
    mem_if.fill_error = 0;
    mem_if.wr_done    = 0;
    mem_if.wr_error   = 0;
    if (!rst_n) begin
      mem_if.rd_ready = 0;
      mem_if.wr_ready = 0;
    end else begin
      automatic int ready[$];
      mem_if.rd_ready = chance(rd_ready_percent);
      mem_if.wr_ready = chance(wr_ready_percent);

      foreach (reads[i]) if (reads[i].due <= cycle + 1) ready.push_back(i);
      if (ready.size() != 0) begin
        int pick;
        pick = ready[below(ready.size())];
        mem_if.fill_valid = 1;
        mem_if.fill_entry = RD_ENTRY_W'(reads[pick].entry);
        mem_if.fill_data = reads[pick].data;
        mem_if.fill_error = reads[pick].error;
        trace(reads[pick].line, $sformatf("memory fill entry %0d data %h", reads[pick].entry,
                                          reads[pick].data[63:0]));
        entry_busy[reads[pick].entry] = 0;
        reads.delete(pick);
      end

      // A hold stops the held line's response and, by order, every later one.
      if (writes.size() != 0 && writes[0].due <= cycle + 1 &&
          !(hold_active && writes[0].line == hold_line && cycle + 1 < hold_release)) begin
        if (hold_active && writes[0].line == hold_line) hold_active = 0;
        mem_if.wr_done = 1;
        writes_open[writes[0].line]--;
        done_cycle_of[writes[0].line] = cycle + 1;
        trace(writes[0].line, "memory wr_done");
        writes.pop_front();
      end
    end
  end

endmodule
