// Cover points of the MRAM controller queues and write outcomes.
`ifndef SYNTHESIS
module bt_mramc_cover
  import bt_pkg::*;
#(
    parameter int SPACE_W = 5
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [       SPACE_W-1:0] occupancy,
    input logic [       SPACE_W-1:0] rd_space,
    input logic                      over_threshold,
    input logic [MRAM_SUBARRAYS-1:0] skip,
    input logic [MRAM_SUBARRAYS-1:0] verify_fail,
    input logic [MRAM_SUBARRAYS-1:0] retire,
    input logic                      forward
);

  // QUEUES
  c_write_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) occupancy == SPACE_W'(MRAM_WQ_ENTRIES));
  c_read_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) rd_space == '0);
  c_over_threshold :
  cover property (@(posedge clk) disable iff (!rst_n) over_threshold);

  // WRITE OUTCOMES
  c_compare_skip :
  cover property (@(posedge clk) disable iff (!rst_n) skip != '0);
  c_verify_fail :
  cover property (@(posedge clk) disable iff (!rst_n) verify_fail != '0);
  c_retire :
  cover property (@(posedge clk) disable iff (!rst_n) retire != '0);
  c_forward :
  cover property (@(posedge clk) disable iff (!rst_n) forward);

endmodule
`endif
