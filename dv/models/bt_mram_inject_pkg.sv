// Test controls and counters of the MRAM array model, indexed by macro instance.
package bt_mram_inject_pkg;

  localparam int MAX_INSTANCES = 64;
  localparam int ROW_W = bt_pkg::MRAM_ROW_W;

  // CONTROLS
  // Every control starts cleared, so that a testbench run from random initial state gets no
  // injected faults unless it asks for them.
  int unsigned busy_cycles[MAX_INSTANCES] = '{default: 0};  // force busy for this many cycles
  int unsigned fail_writes[MAX_INSTANCES] = '{default: 0};  // the next writes fail verify
  bit fail_row_enable[MAX_INSTANCES] = '{default: 0};
  int unsigned fail_row[MAX_INSTANCES] = '{default: 0};  // every write to this row fails
  bit flip_row_request[MAX_INSTANCES] = '{default: 0};
  int unsigned flip_row_index[MAX_INSTANCES] = '{default: 0};
  logic [ROW_W-1:0] flip_row_mask[MAX_INSTANCES] = '{default: 0};
  logic [ROW_W-1:0] flip_read_mask[MAX_INSTANCES] = '{default: 0};  // applied to the next read only

  // COUNTERS
  longint reads_done[MAX_INSTANCES] = '{default: 0};
  longint writes_done[MAX_INSTANCES] = '{default: 0};
  longint write_fails[MAX_INSTANCES] = '{default: 0};
  longint words_written[MAX_INSTANCES] = '{default: 0};  // 64-bit data words, failed writes too

  // Macro numbers are plain ints for the testbench, and only their low bits index the arrays.
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic void clear_all();
    for (int i = 0; i < MAX_INSTANCES; i++) begin
      busy_cycles[i] = 0;
      fail_writes[i] = 0;
      fail_row_enable[i] = 1'b0;
      fail_row[i] = 0;
      flip_row_request[i] = 1'b0;
      flip_row_index[i] = 0;
      flip_row_mask[i] = '0;
      flip_read_mask[i] = '0;
      reads_done[i] = 0;
      writes_done[i] = 0;
      write_fails[i] = 0;
      words_written[i] = 0;
    end
  endfunction

  function automatic void force_busy(int macro, int unsigned cycles);
    busy_cycles[macro] = cycles;
  endfunction

  function automatic void fail_next_writes(int macro, int unsigned count);
    fail_writes[macro] = count;
  endfunction

  function automatic void fail_every_write(int macro, int unsigned row);
    fail_row_enable[macro] = 1'b1;
    fail_row[macro] = row;
  endfunction

  function automatic void stop_row_failures(int macro);
    fail_row_enable[macro] = 1'b0;
  endfunction

  // The model applies a stored flip at its next clock edge.
  function automatic void flip_stored(int macro, int unsigned row, logic [ROW_W-1:0] mask);
    flip_row_request[macro] = 1'b1;
    flip_row_index[macro] = row;
    flip_row_mask[macro] = mask;
  endfunction

  function automatic void flip_next_read(int macro, logic [ROW_W-1:0] mask);
    flip_read_mask[macro] = mask;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
