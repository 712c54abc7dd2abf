// Interface, slot and write-queue properties of the MRAM controller.
`ifndef SYNTHESIS
module bt_mramc_checker
  import bt_pkg::*;
#(
    parameter int SET_W = 10,
    parameter int ENTRIES = 16,
    parameter int SLOTS = 16,
    parameter int SPACE_W = 5,
    parameter int READ_TIMEOUT = 4096  // cycles a read may wait, injected busy included
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     rd_valid,
    input logic [      SPACE_W-1:0] rd_space,
    input logic                     wr_valid,
    input logic [      SPACE_W-1:0] wr_space,
    input logic                     rsp_valid,
    input logic [              1:0] rsp_status,
    input logic [      SPACE_W-1:0] occupancy,
    input logic                     retire_valid,
    input logic                     retire_ready,
    input logic [        SET_W-1:0] retire_set,
    input logic [   MRAM_WAY_W-1:0] retire_way,
    input logic [      SPACE_W-1:0] rd_space_q,
    input logic                     rd_in_valid_q,
    input logic                     new_slot_found,
    input logic                     wr_alloc,
    input logic                     alloc_found,
    input logic [$clog2(SLOTS)-1:0] rsp_slot,
    input logic                     slot_valid_q    [         SLOTS],
    input logic                     dec_in_valid,
    input logic                     dec_in_ready,
    input logic [$clog2(SLOTS)-1:0] dec_in_tag,
    input logic                     dec_out_valid,
    input logic [              1:0] dec_out_status,
    input logic [              1:0] dec_out_errors,
    input logic                     wq_valid_q      [       ENTRIES],
    input logic [        SET_W-1:0] wq_set_q        [       ENTRIES],
    input logic [   MRAM_WAY_W-1:0] wq_way_q        [       ENTRIES],
    input logic                     sub_return_valid[MRAM_SUBARRAYS]
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // PUSHES
  a_rd_push_space :
  assert property (rd_valid |-> rd_space != '0)
  else $error("mramc: read pushed with rd_space zero");

  a_wr_push_space :
  assert property (wr_valid |-> wr_space != '0)
  else $error("mramc: write pushed with wr_space zero");

  a_read_slot_found :
  assert property (rd_in_valid_q |-> new_slot_found)
  else $error("mramc: no free read slot for an accepted read");

  a_write_entry_found :
  assert property (wr_alloc |-> alloc_found)
  else $error("mramc: no free write-queue entry for an accepted write");

  // SPACE IN RESET
  always @(posedge clk) begin
    if (!rst_n) begin
      a_space_in_reset :
      assert (rd_space == '0 && wr_space == '0)
      else $error("mramc: space offered during reset");
    end
  end

  // READS ANSWERED EXACTLY ONCE
  // Every accepted read holds a slot or is in the accept stage, a slot answers only
  // while it is held, and no held slot waits past the timeout.
  logic [SPACE_W-1:0] slots_held;
  logic [$clog2(READ_TIMEOUT+1)-1:0] slot_age_q[SLOTS];

  always_comb begin
    slots_held = '0;
    for (int i = 0; i < SLOTS; i++) slots_held += SPACE_W'(slot_valid_q[i]);
  end

  a_slot_accounting :
  assert property (rd_space_q + slots_held + SPACE_W'(rd_in_valid_q) == SPACE_W'(unsigned'(SLOTS)))
  else $error("mramc: read slots and rd_space disagree");

  a_rsp_from_held_slot :
  assert property (rsp_valid |-> slot_valid_q[rsp_slot])
  else $error("mramc: response from a free slot");

  a_decode_held_slot :
  assert property (dec_in_valid && dec_in_ready |-> slot_valid_q[dec_in_tag])
  else $error("mramc: decoder fed from a free slot");

  a_rsp_status :
  assert property (rsp_valid |-> rsp_status != 2'd3)
  else $error("mramc: undefined response status");

  always_ff @(posedge clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      if (!rst_n || !slot_valid_q[i] || (rsp_valid && rsp_slot == ($clog2(
              SLOTS
          ))'(unsigned'(i)))) begin
        slot_age_q[i] <= '0;
      end else begin
        slot_age_q[i] <= slot_age_q[i] + 1'b1;
      end
    end
  end

  for (genvar i = 0; i < SLOTS; i++) begin : g_slot_age
    a_read_answered :
    assert property (slot_age_q[i] < ($clog2(READ_TIMEOUT + 1))'(unsigned'(READ_TIMEOUT)))
    else $error("mramc: read slot %0d unanswered for %0d cycles", i, READ_TIMEOUT);
  end

  a_decoder_errors :
  assert property (dec_out_valid |-> (dec_out_status == ECC_CORRECTED) == (dec_out_errors != 2'd0))
  else $error("mramc: decoder error count disagrees with its status");

  // WRITE QUEUE
  logic duplicate_row;
  logic [SPACE_W-1:0] entries_held;

  always_comb begin
    duplicate_row = 1'b0;
    entries_held  = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      entries_held += SPACE_W'(wq_valid_q[i]);
      for (int j = i + 1; j < ENTRIES; j++) begin
        if (wq_valid_q[i] && wq_valid_q[j] && wq_set_q[i] == wq_set_q[j] &&
            wq_way_q[i] == wq_way_q[j]) begin
          duplicate_row = 1'b1;
        end
      end
    end
  end

  a_one_entry_per_row :
  assert property (!duplicate_row)
  else $error("mramc: two write-queue entries for one row");

  a_occupancy :
  assert property (occupancy == entries_held)
  else $error("mramc: occupancy differs from the valid entries");

  // RETIREMENT HANDSHAKE
  a_retire_stable :
  assert property (retire_valid && !retire_ready |=> retire_valid && $stable(
      retire_set
  ) && $stable(
      retire_way
  ))
  else $error("mramc: retirement request changed before retire_ready");

  // ARRAY RETURNS
  logic [MRAM_SUBARRAYS-1:0] returns;

  always_comb begin
    for (int s = 0; s < MRAM_SUBARRAYS; s++) returns[s] = sub_return_valid[s];
  end

  a_one_return :
  assert property ($onehot0(returns))
  else $error("mramc: two array reads returned in one cycle");

endmodule

`endif
