// Properties of the tag-shadow engine's read path and tag-row handshakes.
`ifndef SYNTHESIS

module bt_pwr_shadow_checker
  import bt_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      in_valid,
    input logic                      in_ready,
    input logic                      out_valid,
    input logic [               1:0] out_status,
    input logic [               1:0] decode_errors,
    input logic [MRAM_SUBARRAYS-1:0] rd_valid,
    input logic [MRAM_SUBARRAYS-1:0] read_valid,
    input logic [MRAM_SUBARRAYS-1:0] load_valid,
    input logic [MRAM_SUBARRAYS-1:0] load_ready,
    input logic                      tag_rd_valid,
    input logic                      tag_rd_ready,
    input logic                      tag_wr_valid,
    input logic                      tag_wr_ready,
    input logic                      restore_busy,
    input logic                      sealed
);

  // Reads issue two cycles apart, so a word never meets the decoder's busy cycle.
  a_decode_ready :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_ready);

  a_decode_count :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |->
                   (ecc_status_e'(out_status) == ECC_CORRECTED) == (decode_errors != '0));

  a_one_read_back :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_valid));

  a_one_read_issued :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(read_valid));

  a_load_free :
  assert property (@(posedge clk) disable iff (!rst_n) (load_valid & ~load_ready) == '0);

  a_read_or_load :
  assert property (@(posedge clk) disable iff (!rst_n) (read_valid & load_valid) == '0);

  a_tag_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n) tag_rd_valid && !tag_rd_ready |=>
                   tag_rd_valid);

  a_tag_wr_held :
  assert property (@(posedge clk) disable iff (!rst_n) tag_wr_valid && !tag_wr_ready |=>
                   tag_wr_valid);

  // Tag rows are written only while the bank is held out of service.
  a_tag_wr_in_restore :
  assert property (@(posedge clk) disable iff (!rst_n) tag_wr_valid |-> restore_busy);

  a_sealed_after_wake :
  assert property (@(posedge clk) disable iff (!rst_n) sealed |-> !restore_busy);

endmodule

`endif
