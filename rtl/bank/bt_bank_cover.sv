// Cover points of the bank tables and of the initialization walk.
`ifndef SYNTHESIS
module bt_bank_cover
  import bt_pkg::*;
  import bt_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Entries are bound whole, and the points read only their valid bits.
    /* verilator lint_off UNUSEDSIGNAL */
    input mshr_t    [          MSHRS-1:0] mshr,
    input backinv_t [BACKINV_ENTRIES-1:0] backinv,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [  EVICT_ENTRIES-1:0] evict_valid,
    input logic     [    AWR_ENTRIES-1:0] await_valid,
    input logic     [ REPLAY_ENTRIES-1:0] replay_valid,
    input logic                           walking,
    input logic                           bank_ready
);

  logic [MSHRS-1:0] mshr_valid;
  logic [BACKINV_ENTRIES-1:0] backinv_valid;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) mshr_valid[m] = mshr[m].valid;
    for (int b = 0; b < BACKINV_ENTRIES; b++) backinv_valid[b] = backinv[b].valid;
  end

  // FULL TABLES
  c_mshr_full :
  cover property (@(posedge clk) disable iff (!rst_n) mshr_valid == '1);
  c_evict_full :
  cover property (@(posedge clk) disable iff (!rst_n) evict_valid == '1);
  c_replay_full :
  cover property (@(posedge clk) disable iff (!rst_n) replay_valid == '1);
  c_backinv_full :
  cover property (@(posedge clk) disable iff (!rst_n) backinv_valid == '1);
  c_await_full :
  cover property (@(posedge clk) disable iff (!rst_n) await_valid == '1);

  // INITIALIZATION
  c_walk :
  cover property (@(posedge clk) disable iff (!rst_n) walking);
  c_bank_ready :
  cover property (@(posedge clk) disable iff (!rst_n) !bank_ready ##1 bank_ready);

endmodule
`endif
