// BANDWIDTH WINDOW
bit     measuring = 0;
longint window_cycles;
longint rsp_beats     [NUM_CORES];
longint rsp_data_beats[NUM_CORES];
longint req_beats     [NUM_CORES];
longint lines_returned[NUM_CORES];
longint axi_r_beats;
longint axi_w_beats;

// predictor stalls of every bank since reset, as PERF[1] counts them
longint place_stall_cycles = 0;

always @(posedge clk) begin
  if (!rst_n) place_stall_cycles = 0;
  else if (l2_ready) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_events[b].place_stall) place_stall_cycles = place_stall_cycles + 1;
    end
  end
end

always @(posedge clk) begin
  if (measuring) begin
    window_cycles++;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (core_rsp_valid[c] && core_rsp_ready[c]) begin
        rsp_beats[c]++;
        if (core_rsp_opcode[c] == RSP_DATA) rsp_data_beats[c]++;
        if (core_rsp_opcode[c] == RSP_DATA && core_rsp_last[c]) lines_returned[c]++;
      end
      if (core_req_valid[c] && core_req_ready[c]) req_beats[c]++;
    end
    if (m_axi_rvalid && m_axi_rready) axi_r_beats++;
    if (m_axi_wvalid && m_axi_wready) axi_w_beats++;
  end
end

function automatic void open_window();
  /*verilator no_inline_task*/
  window_cycles = 0;
  axi_r_beats   = 0;
  axi_w_beats   = 0;
  for (int c = 0; c < NUM_CORES; c++) begin
    rsp_beats[c] = 0;
    rsp_data_beats[c] = 0;
    req_beats[c] = 0;
    lines_returned[c] = 0;
  end
  measuring = 1;
endfunction

function automatic real percent(input longint part, input longint whole);
  /*verilator no_inline_task*/
  return (whole == 0) ? 0.0 : 100.0 * real'(part) / real'(whole);
endfunction

// STREAM SOURCES
line_t stream_lines[NUM_CORES][$];
int    stream_next [NUM_CORES];

// Lines of one core, spread over every bank and over distinct sets.
function automatic void build_stream_lines(input int lines_per_core, input longint tag_base);
  /*verilator no_inline_task*/
  for (int c = 0; c < NUM_CORES; c++) begin
    stream_lines[c].delete();
    stream_next[c] = 0;
    for (int i = 0; i < lines_per_core; i++) begin
      int set;
      set = (i * 37 + c * 211 + 5) % SETS_PER_BANK;
      stream_lines[c].push_back(make_line(i % NUM_BANKS, set, tag_base + 64'(c * 4096 + i)));
    end
  end
endfunction

// Keep every core's command queue topped up with one kind of command over its own lines.
task automatic stream(input cmd_kind_e kind, input int cycles, input bit wrap);
  /*verilator no_inline_task*/
  for (int t = 0; t < cycles; t++) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      while (cmd_q[c].size() < 8 && (wrap || stream_next[c] < stream_lines[c].size())) begin
        cmd_t cmd;
        cmd = new_cmd(kind, stream_lines[c][stream_next[c]%stream_lines[c].size()]);
        void'(push_cmd(c, cmd));
        stream_next[c]++;
      end
    end
    tick();
  end
endtask

// Load every stream line once and drop it from the L1s with Evict, so the lines are resident
// in the L2 (MRAM ways under the static rule) and in no L1.
task automatic warm_stream_lines();
  /*verilator no_inline_task*/
  for (int i = 0; i < stream_lines[0].size(); i++) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      while (cmd_q[c].size() >= 8) tick();
      void'(push_cmd(c, new_cmd(CMD_LOAD, stream_lines[c][i])));
    end
  end
  wait_idle();
  for (int c = 0; c < NUM_CORES; c++) void'(push_cmd(c, new_cmd(CMD_FLUSH, '0)));
  wait_idle();
  // let the MRAM write queues drain the fills
  tick(3000);
endtask

function automatic longint counter_value(input int n);
  /*verilator no_inline_task*/
  return longint'(event_model[n]);
endfunction

task automatic report_window(input string name, input real target, input bit data_only,
                             input bit enforce);
  /*verilator no_inline_task*/
  real worst;
  worst = 100.0;
  for (int c = 0; c < NUM_CORES; c++) begin
    real busy, data;
    busy = percent(rsp_beats[c], window_cycles);
    data = percent(rsp_data_beats[c], window_cycles);
    $display(
        "BANDWIDTH %s core%0d %.1f%% response channel, %.1f%% data beats, %0d lines in %0d cycles",
        name, c, busy, data, lines_returned[c], window_cycles);
    if ((data_only ? data : busy) < worst) worst = data_only ? data : busy;
  end
  if (enforce) begin
    expect_true(
        worst >= target, $sformatf(
        "%s: the worst core got %.1f%% of its response channel, target %.1f%%", name, worst, target
        ));
  end
endtask

// STREAMING READ HITS
// Every core streams ReadShared over its own resident lines. With a small L1 each read follows
// the Evict of the core's oldest line on the same request channel, and every Evict costs a
// one-beat Ack on the response channel, so data beats can fill at most four cycles in five and
// the target applies to the whole channel. With +STREAM_LINES larger than the window needs and
// an L1 that holds them all, no line is evicted and the target applies to the data beats.
task automatic test_stream_hits();
  /*verilator no_inline_task*/
  int window;
  int lines;
  bit data_only;
  bit learned;
  bit error;
  logic [31:0] perf_from, perf_to;
  if (!$value$plusargs("WINDOW=%d", window)) window = 4000;
  if (!$value$plusargs("STREAM_LINES=%d", lines)) lines = 128;
  data_only = $test$plusargs("BW_DATA");
  learned = $test$plusargs("LEARNED");
  if (learned) set_learned();
  build_stream_lines(lines, 64'h4_0000);
  warm_stream_lines();
  stream(CMD_LOAD, 600, 1);
  if (learned) apb_read(12'h0C4, perf_from, error);
  open_window();
  stream(CMD_LOAD, window, 1);
  measuring = 0;
  if (learned) apb_read(12'h0C4, perf_to, error);
  report_window(data_only ? "stream_hits_no_evict" : "stream_hits", 90.0, data_only, 1);

  // PERF[1] over the window, then against the stall events the banks reported since reset
  if (learned) begin
    logic [31:0] perf;
    $display("BANDWIDTH stream_hits place_stall %.1f%%", percent(longint'(perf_to - perf_from),
                                                                  window_cycles * NUM_BANKS));
    wait_quiet();
    apb_read(12'h0C4, perf, error);
    soft_check(longint'(perf) == place_stall_cycles, $sformatf(
               "PERF[1] reads %0d, the banks reported %0d predictor stall cycles",
               perf,
               place_stall_cycles
               ));
  end
  wait_idle();
  end_check();
endtask

// MISS STREAMS
// Every core reads lines that are in no cache, with the memory at 60 cycles and no
// backpressure. R-channel transfers are counted over the window.
task automatic test_stream_misses();
  /*verilator no_inline_task*/
  int  window;
  real r_share;
  if (!$value$plusargs("WINDOW=%d", window)) window = 4000;
  build_stream_lines(window / 4 + 400, 64'h8_0000);
  stream(CMD_LOAD, 600, 0);
  open_window();
  stream(CMD_LOAD, window, 0);
  measuring = 0;
  r_share   = percent(axi_r_beats, window_cycles);
  $display("BANDWIDTH stream_misses axi_r %.1f%% of %0d cycles (%0d beats), memory latency %0d",
           r_share, window_cycles, axi_r_beats, u_mem.latency);
  report_window("stream_misses", 0.0, 0, 0);
  expect_true(r_share >= 80.0, $sformatf(
              "stream_misses: R channel busy in %.1f%% of the cycles, target 80%%", r_share));
  wait_idle();
  end_check();
endtask

// READ-MODIFY-WRITE OVER RESIDENT MRAM LINES
// Every core stores to its own lines resident in MRAM: ReadUnique hits, the store dirties the
// line, and the L1 writes it back when it makes room. Reported only.
task automatic test_stream_rmw();
  /*verilator no_inline_task*/
  int window;
  longint mram_writes_before, write_hits_before[2];
  if (!$value$plusargs("WINDOW=%d", window)) window = 4000;
  build_stream_lines(128, 64'hC_0000);
  warm_stream_lines();
  stream(CMD_STORE, 600, 1);
  open_window();
  mram_writes_before   = counter_value(9);
  write_hits_before[0] = counter_value(2);
  write_hits_before[1] = counter_value(3);
  stream(CMD_STORE, window, 1);
  measuring = 0;
  report_window("rmw_mram", 0.0, 1, 0);
  $display(
      "BANDWIDTH rmw_mram events: %0d MRAM line writes (%.3f per cycle per bank), %0d SRAM and %0d MRAM write hits",
      counter_value(9) - mram_writes_before, real'(counter_value(9
      ) - mram_writes_before) / real'(window_cycles * NUM_BANKS), counter_value(2
      ) - write_hits_before[0], counter_value(3) - write_hits_before[1]);
  wait_idle();
  end_check();
endtask
