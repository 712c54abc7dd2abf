// Read hazard properties of the MSHR memory reads against queued writes.
`ifndef SYNTHESIS
module bt_mshr_checker
  import bt_pkg::*;
  import bt_bank_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input mshr_t [        MSHRS-1:0]                  entry,
    input logic  [EVICT_ENTRIES-1:0]                  evict_valid,
    input logic  [EVICT_ENTRIES-1:0][LINE_ADDR_W-1:0] evict_line,
    input logic  [  AWR_ENTRIES-1:0]                  await_valid,
    input logic  [  AWR_ENTRIES-1:0][LINE_ADDR_W-1:0] await_line,
    input logic                                       read_hazard,
    input logic                                       read_valid,
    input logic                                       read_refetch,
    input logic  [       MSHR_W-1:0]                  read_index
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // CANDIDATE AND ITS LINE
  logic                   candidate_valid;
  logic [     MSHR_W-1:0] candidate;
  logic [LINE_ADDR_W-1:0] candidate_line;
  logic                   line_queued;  // an eviction or unanswered write holds the line

  always_comb begin
    candidate_valid = 1'b0;
    candidate = '0;
    for (int m = 0; m < MSHRS; m++) begin
      if (!candidate_valid && entry[m].valid && entry[m].phase == MSHR_READ) begin
        candidate_valid = 1'b1;
        candidate = MSHR_W'(m);
      end
    end
    candidate_line = entry[candidate].line;
    line_queued = 1'b0;
    for (int e = 0; e < EVICT_ENTRIES; e++) begin
      if (evict_valid[e] && evict_line[e] == candidate_line) line_queued = 1'b1;
    end
    for (int a = 0; a < AWR_ENTRIES; a++) begin
      if (await_valid[a] && await_line[a] == candidate_line) line_queued = 1'b1;
    end
  end

  // PROPERTIES
  a_read_hazard :
  assert property (candidate_valid |-> read_hazard == line_queued)
  else
    $error(
        "mshr: read hazard %0d for MSHR %0d, its line is %0squeued",
        read_hazard,
        candidate,
        line_queued ? "" : "not "
    );

  // In the first cycle after a reset the previous cycle shows the state from before the reset,
  // so properties that look back also require rst_n in the previous cycle.
  a_read_clear :
  assert property ($rose(
      read_valid
  ) && !read_refetch && $past(
      rst_n
  ) |-> $past(
      candidate_valid && !line_queued
  ) && read_index == $past(
      candidate
  ))
  else $error("mshr: memory read of MSHR %0d chosen while its line was queued", read_index);

endmodule
`endif
