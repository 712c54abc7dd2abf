// ARRAY ACCESS COUNTS
// The SRAM and MRAM models count every read and write they perform, and the AXI memory model
// counts every AR and AW it accepts. The energy of a run is taken from these counts with the
// E_* weights, independently of the design's counter 15. Only the arrays of the banks count:
// data ways, tag ways and MRAM data sub-arrays, never the tag shadow.
localparam int ACCESS_KINDS = 8;
localparam int ACCESS_SRAM_RD = 0;
localparam int ACCESS_SRAM_WR = 1;
localparam int ACCESS_MRAM_RD = 2;
localparam int ACCESS_MRAM_WR = 3;
localparam int ACCESS_TAG_RD = 4;
localparam int ACCESS_TAG_WR = 5;
localparam int ACCESS_MEM_RD = 6;
localparam int ACCESS_MEM_WR = 7;
localparam int ARRAY_MRAM_MACROS_PER_BANK = 8;  // data sub-arrays first, model numbering

typedef longint access_counts_t[ACCESS_KINDS];

// reset values of E_SRAM_RD to E_MEM_WR
localparam int unsigned ARRAY_DEFAULT_WEIGHT[ACCESS_KINDS] = '{
    180, 180, 80, 690, 10, 10, 2000, 2000
};

string access_name[ACCESS_KINDS] = '{
    "sram_reads",
    "sram_writes",
    "mram_reads",
    "mram_writes",
    "tag_reads",
    "tag_writes",
    "memory_reads",
    "memory_writes"
};

int array_tag_ram[NUM_BANKS][NUM_WAYS];
int array_data_ram[NUM_BANKS][SRAM_WAYS];
longint array_tag_reads_seen[NUM_BANKS][NUM_WAYS];
longint array_tag_writes_seen[NUM_BANKS][NUM_WAYS];
longint array_tag_cycles[NUM_BANKS][2];  // cycles with a tag read, cycles with a tag write
bit array_found = 0;
longint array_last_change = 0;  // edge count of the last access of any kind
longint array_edges = 0;
longint array_total_seen = 0;

// The models register at time 0, so the lookup waits for the first falling edge.
initial begin
  @(negedge clk);
  for (int b = 0; b < NUM_BANKS; b++) begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      array_tag_ram[b][w] = bt_sram_inject_pkg::find(
          $sformatf("g_bank[%0d].", b), $sformatf(".u_pipe.u_arrays.g_tag[%0d].", w)
      );
      array_tag_reads_seen[b][w] = bt_sram_inject_pkg::reads_done[array_tag_ram[b][w]];
      array_tag_writes_seen[b][w] = bt_sram_inject_pkg::writes_done[array_tag_ram[b][w]];
    end
    for (int w = 0; w < SRAM_WAYS; w++) begin
      array_data_ram[b][w] = bt_sram_inject_pkg::find(
          $sformatf("g_bank[%0d].", b), $sformatf(".u_pipe.u_arrays.g_data[%0d].", w)
      );
    end
    array_tag_cycles[b] = '{0, 0};
  end
  array_found = 1;
end

// A bank reads all its tag ways in one pass, so a tag read is a cycle in which any tag way of
// the bank was read, and a tag write likewise. Sampled on the falling edge, after every model
// has taken the rising one.
always @(negedge clk) begin
  if (array_found) begin
    longint total;
    total = 0;
    array_edges++;
    for (int b = 0; b < NUM_BANKS; b++) begin
      bit tag_read, tag_write;
      tag_read  = 0;
      tag_write = 0;
      for (int w = 0; w < NUM_WAYS; w++) begin
        longint reads, writes;
        reads  = bt_sram_inject_pkg::reads_done[array_tag_ram[b][w]];
        writes = bt_sram_inject_pkg::writes_done[array_tag_ram[b][w]];
        if (reads != array_tag_reads_seen[b][w]) tag_read = 1;
        if (writes != array_tag_writes_seen[b][w]) tag_write = 1;
        array_tag_reads_seen[b][w]  = reads;
        array_tag_writes_seen[b][w] = writes;
      end
      if (tag_read) array_tag_cycles[b][0]++;
      if (tag_write) array_tag_cycles[b][1]++;
    end
    total = array_grand_total();
    if (total != array_total_seen) array_last_change = array_edges;
    array_total_seen = total;
  end
end

function automatic longint array_grand_total();
  /*verilator no_inline_task*/
  access_counts_t counts;
  longint total;
  array_counts(counts);
  total = 0;
  foreach (counts[k]) total += counts[k];
  return total;
endfunction

// Counts since time 0. Runs compare two snapshots.
function automatic void array_counts(output access_counts_t counts);
  /*verilator no_inline_task*/
  foreach (counts[k]) counts[k] = 0;
  for (int b = 0; b < NUM_BANKS; b++) begin
    for (int w = 0; w < SRAM_WAYS; w++) begin
      counts[ACCESS_SRAM_RD] += bt_sram_inject_pkg::reads_done[array_data_ram[b][w]];
      counts[ACCESS_SRAM_WR] += bt_sram_inject_pkg::writes_done[array_data_ram[b][w]];
    end
    for (int s = 0; s < MRAM_SUBARRAYS; s++) begin
      counts[ACCESS_MRAM_RD] +=
          bt_mram_inject_pkg::reads_done[b*ARRAY_MRAM_MACROS_PER_BANK+s];
      counts[ACCESS_MRAM_WR] +=
          bt_mram_inject_pkg::writes_done[b*ARRAY_MRAM_MACROS_PER_BANK+s];
    end
    counts[ACCESS_TAG_RD] += array_tag_cycles[b][0];
    counts[ACCESS_TAG_WR] += array_tag_cycles[b][1];
  end
  counts[ACCESS_MEM_RD] = u_mem.reads_issued;
  counts[ACCESS_MEM_WR] = u_mem.writes_issued;
endfunction

function automatic void array_delta(input access_counts_t earlier, input access_counts_t later,
                                    output access_counts_t delta);
  /*verilator no_inline_task*/
  foreach (delta[k]) delta[k] = later[k] - earlier[k];
endfunction

function automatic longint array_energy(input access_counts_t delta,
                                        input int unsigned weight[ACCESS_KINDS]);
  /*verilator no_inline_task*/
  longint energy;
  energy = 0;
  foreach (delta[k]) energy += delta[k] * longint'(weight[k]);
  return energy;
endfunction

function automatic string array_text(input access_counts_t delta);
  /*verilator no_inline_task*/
  string text;
  text = "";
  foreach (delta[k]) text = {text, $sformatf(" %s=%0d", access_name[k], delta[k])};
  return text;
endfunction

// Quiet: no array or memory access for the given number of cycles.
task automatic wait_arrays_quiet(input int cycles = 400, input int timeout = 400_000);
  /*verilator no_inline_task*/
  longint start;
  start = array_edges;
  while (array_edges - array_last_change < cycles) begin
    @(posedge clk);
    if (array_edges - start > timeout) begin
      fail($sformatf("arrays still busy %0d cycles after the traffic ended", timeout));
    end
  end
endtask
