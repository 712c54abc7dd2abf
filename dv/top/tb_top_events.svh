// EVENT MODEL
// The bank event outputs are read through hierarchical references and summed here the way
// doc/interface.rst defines the event counters, so the counters and the energy estimate can be
// compared with an independent sum.
bank_events_t bank_events[NUM_BANKS];

assign bank_events[0] = u_dut.g_bank[0].u_bank.events;
assign bank_events[1] = u_dut.g_bank[1].u_bank.events;
assign bank_events[2] = u_dut.g_bank[2].u_bank.events;
assign bank_events[3] = u_dut.g_bank[3].u_bank.events;

localparam int EVENT_COUNTERS = 16;
localparam int HISTORY = 64;

typedef enum int {
  W_SRAM_RD,
  W_SRAM_WR,
  W_MRAM_RD,
  W_MRAM_WR,
  W_TAG_RD,
  W_TAG_WR,
  W_MEM_RD,
  W_MEM_WR
} weight_e;

logic [63:0] event_model[EVENT_COUNTERS];
logic [63:0] event_history[EVENT_COUNTERS][HISTORY];  // model after each edge, by cycle
int unsigned energy_weight[8] = '{180, 180, 80, 690, 10, 10, 2000, 2000};

function automatic int unsigned events_in(input bank_events_t e, input int n);
  /*verilator no_inline_task*/
  case (n)
    0: return e.read_hit_sram;
    1: return e.read_hit_mram;
    2: return e.write_hit_sram;
    3: return e.write_hit_mram;
    4: return e.demand_miss;
    5: return e.write_back;
    6: return e.mem_write;
    7: return e.snoop_sent;
    8: return e.back_invalidation;
    9: return e.mram_writes;
    10: return e.migration;
    11: return e.bypass;
    12: return e.ecc_corrected;
    13: return e.ecc_uncorrectable;
    14: return e.tag_read + e.tag_write;
    default: return 0;
  endcase
endfunction

// Counter 15 is modelled from the array and memory access counts of tb_array_energy.svh, not
// from the bank events: every access found since the last falling edge, at the weights then in
// force, from l2_ready on. The one-cycle lag does not matter at the quiet points where counters
// are compared.
//
// A write to counter 15 splits the accesses by their bank reports, which can come a few cycles
// before or after the array access. At the write the model keeps the energy the banks reported
// from six cycles before its edge on, less what the arrays have not yet shown of it, so its value
// is again exact at the next quiet point.
access_counts_t energy_seen;
bit energy_seen_valid = 0;
longint energy_pending = 0;
longint energy_array_total = 0;  // array energy added to the model since l2_ready
longint energy_report_total = 0;  // energy the banks reported since l2_ready
longint energy_report_history[8];  // energy_report_total after each edge

function automatic longint reported_energy(input bank_events_t e);
  return longint'(e.sram_read) * energy_weight[W_SRAM_RD]
      + longint'(e.sram_write) * energy_weight[W_SRAM_WR]
      + longint'(e.mram_reads) * energy_weight[W_MRAM_RD]
      + longint'(e.mram_writes) * energy_weight[W_MRAM_WR]
      + longint'(e.tag_read) * energy_weight[W_TAG_RD]
      + longint'(e.tag_write) * energy_weight[W_TAG_WR]
      + longint'(e.mem_read) * energy_weight[W_MEM_RD]
      + longint'(e.mem_write) * energy_weight[W_MEM_WR];
endfunction

// An access counts only when l2_ready is high after the edge that made it, so that no write of
// the initialization walk counts. At 1,024 sets the last tag write of the walk can be made at the
// edge before the banks become ready.
always @(negedge clk) begin
  if (array_found) begin
    access_counts_t now;
    array_counts(now);
    if (energy_seen_valid && l2_ready) begin
      foreach (now[k]) energy_pending += (now[k] - energy_seen[k]) * longint'(energy_weight[k]);
    end
    energy_seen = now;
    energy_seen_valid = 1;
  end
end

longint last_event_cycle = 0;

// Events reach counters 0 to 14 two cycles after a bank reports them and counter 15 six cycles
// after, and a write keeps the events that reach the counter at its own edge. So the written
// value gains every event reported from that many cycles before the write on.
localparam int MAX_REACH = 8;

logic [63:0] recent[EVENT_COUNTERS][MAX_REACH];  // each counter's gain at the last edges

function automatic int reach_of(input int n);
  /*verilator no_inline_task*/
  return (n == 15) ? 6 : 2;
endfunction

function automatic void model_counter_write(input logic [11:0] addr, input logic [31:0] data,
                                            input logic [3:0] strobe);
  /*verilator no_inline_task*/
  int n;
  logic [31:0] word;
  n = int'((addr - 12'h100) >> 3);
  word = addr[2] ? event_model[n][63:32] : event_model[n][31:0];
  for (int i = 0; i < 4; i++) if (strobe[i]) word[8*i+:8] = data[8*i+:8];
  if (addr[2]) event_model[n][63:32] = word;
  else event_model[n][31:0] = word;
  if (n == EVENT_COUNTERS - 1) begin
    event_model[n] += 64'(energy_array_total
                          - energy_report_history[(cycle-reach_of(n)-1)%MAX_REACH]);
  end else begin
    for (int d = 1; d <= reach_of(n); d++) event_model[n] += recent[n][(cycle-d)%MAX_REACH];
  end
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    foreach (event_model[n]) event_model[n] = '0;
    foreach (recent[n, d]) recent[n][d] = '0;
    energy_weight  = '{180, 180, 80, 690, 10, 10, 2000, 2000};
    energy_pending = 0;
    energy_array_total = 0;
    energy_report_total = 0;
    foreach (energy_report_history[d]) energy_report_history[d] = 0;
  end else if (l2_ready) begin
    if (psel && penable && pready && pwrite && !pslverr && paddr >= 12'h100 &&
          paddr < 12'h180 && paddr[1:0] == 0) begin
      model_counter_write(paddr, pwdata, pstrb);
    end
    foreach (recent[n]) recent[n][cycle%MAX_REACH] = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_events[b] != '0) last_event_cycle = cycle;
      for (int n = 0; n < EVENT_COUNTERS - 1; n++) begin
        recent[n][cycle%MAX_REACH] += 64'(events_in(bank_events[b], n));
      end
    end
    recent[15][cycle%MAX_REACH] += 64'(energy_pending);
    energy_array_total += energy_pending;
    energy_pending = 0;
    for (int b = 0; b < NUM_BANKS; b++) energy_report_total += reported_energy(bank_events[b]);
    energy_report_history[cycle%MAX_REACH] = energy_report_total;
    foreach (event_model[n]) event_model[n] += recent[n][cycle%MAX_REACH];

    // a new weight applies from the cycle after its write
    if (psel && penable && pready && pwrite && !pslverr && paddr >= 12'h030 &&
          paddr <= 12'h04C && paddr[1:0] == 0) begin
      for (int i = 0; i < 2; i++) begin
        if (pstrb[i]) energy_weight[(paddr-12'h030)>>2][8*i+:8] = pwdata[8*i+:8];
      end
    end
  end else begin
    energy_pending = 0;  // initialization and restore, before the counters start
  end
  foreach (event_model[n]) event_history[n][cycle%HISTORY] = event_model[n];
end
