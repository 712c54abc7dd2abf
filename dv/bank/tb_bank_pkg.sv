package tb_bank_pkg;
  import bt_pkg::*;

  typedef logic [LINE_ADDR_W-1:0] line_t;
  typedef logic [LINE_W-1:0] data_t;

  longint unsigned cycle = 0;  // rising edges since time zero

  // FAILURE REPORT
  function automatic void fail(input string message);
    $display("FAIL at cycle %0d: %s", cycle, message);
    $fatal(1, "%s", message);
  endfunction

  // LINE TRACE
  bit    trace_on = 0;
  bit    trace_all = 0;
  line_t trace_line;

  function automatic void trace(input line_t line, input string message);
    if (trace_on && (trace_all || line == trace_line)) $display("trace %0d: line %h %s", cycle, line, message);
  endfunction

  // RANDOM NUMBERS
  // A private xorshift generator keeps every run reproducible from +seed alone.
  longint unsigned rng_state = 64'h2545_F491_4F6C_DD1D;

  function automatic void rng_seed(input int unsigned seed);
    rng_state = 64'h2545_F491_4F6C_DD1D ^ ({32'h0, seed} * 64'h9E37_79B9_7F4A_7C15);
    if (rng_state == 0) rng_state = 1;
  endfunction

  function automatic longint unsigned rng();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return rng_state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function automatic int unsigned below(input int unsigned limit);
    if (limit == 0) return 0;
    return int'(rng() % longint'(limit));
  endfunction

  function automatic bit chance(input int unsigned percent);
    return below(100) < percent;
  endfunction

  function automatic int unsigned between(input int unsigned low, input int unsigned high);
    if (high <= low) return low;
    return low + below(high - low + 1);
  endfunction

  // MEMORY CONTENTS
  function automatic data_t initial_line(input line_t line);
    /*verilator no_inline_task*/
    data_t value;
    for (int word = 0; word < WORDS_PER_LINE; word++) begin
      logic [63:0] mixed;
      mixed = {30'h0, line} * 64'h9E37_79B9_7F4A_7C15;
      mixed ^= 64'(word) * 64'hC2B2_AE3D_27D4_EB4F;
      mixed ^= mixed >> 29;
      value[word*64+:64] = mixed;
    end
    return value;
  endfunction

  data_t memory[line_t];

  function automatic data_t memory_line(input line_t line);
    if (memory.exists(line)) return memory[line];
    return initial_line(line);
  endfunction

  // MEMORY MODEL CONTROLS
  int unsigned fill_latency_min = 20;
  int unsigned fill_latency_max = 60;
  int unsigned done_latency_min = 4;
  int unsigned done_latency_max = 40;
  int unsigned rd_ready_percent = 80;
  int unsigned wr_ready_percent = 80;

  bit hold_armed = 0;  // hold write responses once hold_line is written
  line_t hold_line;
  bit hold_active = 0;
  longint unsigned hold_taken_cycle;
  longint unsigned hold_release = 64'hFFFF_FFFF_FFFF_FFFF;
  longint unsigned done_cycle_of[line_t];  // last wr_done of each line

  bit fill_error_armed = 0;
  line_t fill_error_line;

  int unsigned reads_of[line_t];
  int unsigned writes_of[line_t];
  int unsigned total_reads = 0;
  int unsigned total_writes = 0;

endpackage
