// Interface, slot and write-queue properties of the MRAM controller.
`ifndef SYNTHESIS
module bt_mramc_checker
  import bt_pkg::*;
  import bt_mramc_pkg::*;
#(
    parameter int SET_W = 10,
    parameter int ENTRIES = 16,
    parameter int SLOTS = 16,
    parameter int SPACE_W = 5,
    parameter int TAG_W = 6,
    parameter int READ_TIMEOUT = 4096  // cycles a read may wait, injected busy included
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               rd_valid,
    input logic         [        SPACE_W-1:0] rd_space,
    input logic         [          SET_W-1:0] rd_set,
    input logic         [     MRAM_WAY_W-1:0] rd_way,
    input logic         [          TAG_W-1:0] rd_tag,
    input logic         [          SET_W-1:0] wr_set,
    input logic         [     MRAM_WAY_W-1:0] wr_way,
    input logic         [         LINE_W-1:0] wr_data,
    input logic         [          TAG_W-1:0] rsp_tag,
    input logic         [         LINE_W-1:0] rsp_data,
    input logic         [         LINE_W-1:0] retire_data,
    input logic                               wr_valid,
    input logic         [        SPACE_W-1:0] wr_space,
    input logic                               rsp_valid,
    input logic         [                1:0] rsp_status,
    input logic         [        SPACE_W-1:0] occupancy,
    input logic                               retire_valid,
    input logic                               retire_ready,
    input logic         [          SET_W-1:0] retire_set,
    input logic         [     MRAM_WAY_W-1:0] retire_way,
    input logic         [        SPACE_W-1:0] rd_space_q,
    input logic                               rd_in_valid_q,
    input logic                               new_slot_found,
    input logic                               wr_alloc,
    input logic                               alloc_found,
    input logic         [  $clog2(SLOTS)-1:0] rsp_slot,
    input logic                               slot_valid_q    [         SLOTS],
    input logic                               dec_in_valid,
    input logic                               dec_in_ready,
    input logic         [  $clog2(SLOTS)-1:0] dec_in_tag,
    input logic                               dec_out_valid,
    input logic         [                1:0] dec_out_status,
    input logic         [                1:0] dec_out_errors,
    input logic                               wq_valid_q      [       ENTRIES],
    input logic         [          SET_W-1:0] wq_set_q        [       ENTRIES],
    input logic         [     MRAM_WAY_W-1:0] wq_way_q        [       ENTRIES],
    input logic                               sub_return_valid[MRAM_SUBARRAYS],
    input entry_state_e                       wq_state_q      [       ENTRIES],
    input logic                               wq_restart_q    [       ENTRIES],
    input logic                               wr_in_valid_q,
    input logic         [        ENTRIES-1:0] wr_hit,
    input logic         [$clog2(ENTRIES)-1:0] alloc_entry,
    input logic                               retire_fire,
    input logic         [$clog2(ENTRIES)-1:0] retire_entry_q,
    input logic                               sub_start       [MRAM_SUBARRAYS],
    input logic         [$clog2(ENTRIES)-1:0] sub_head_entry  [MRAM_SUBARRAYS],
    input logic         [$clog2(ENTRIES)-1:0] sub_active_entry[MRAM_SUBARRAYS],
    input logic                               sub_finish      [MRAM_SUBARRAYS],
    input finish_e                            sub_finish_kind [MRAM_SUBARRAYS],
    input logic                               sub_queue_pop   [MRAM_SUBARRAYS]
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

  // ENTRY IDENTITY
  // Each engine finishes exactly the entry it started, and starts the oldest live entry of its
  // sub-array. Allocations are numbered here, and an entry that was restarted or kept alive by
  // a merge keeps its number, so it stays ahead of every later allocation.
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int SUB_W = $clog2(MRAM_SUBARRAYS);

  logic                             engine_busy_q [MRAM_SUBARRAYS];
  logic        [       ENTRY_W-1:0] engine_entry_q[MRAM_SUBARRAYS];
  int unsigned                      alloc_number_q[       ENTRIES];
  int unsigned                      alloc_count_q;
  logic        [MRAM_SUBARRAYS-1:0] start_oldest;
  logic        [       ENTRIES-1:0] entry_finish;
  logic        [       ENTRIES-1:0] entry_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_count_q <= 0;
      for (int i = 0; i < MRAM_SUBARRAYS; i++) engine_busy_q[i] <= 1'b0;
    end else begin
      if (wr_alloc) begin
        alloc_number_q[alloc_entry] <= alloc_count_q;
        alloc_count_q <= alloc_count_q + 1;
      end
      for (int i = 0; i < MRAM_SUBARRAYS; i++) begin
        if (sub_start[i]) begin
          engine_busy_q[i]  <= 1'b1;
          engine_entry_q[i] <= sub_head_entry[i];
        end else if (sub_finish[i]) begin
          engine_busy_q[i] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    entry_finish = '0;
    entry_start  = '0;
    for (int i = 0; i < MRAM_SUBARRAYS; i++) begin
      start_oldest[i] = 1'b1;
      for (int e = 0; e < ENTRIES; e++) begin
        if (wq_valid_q[e] && wq_state_q[e] != ENTRY_RETIRE &&
            wq_set_q[e][SUB_W-1:0] == SUB_W'(unsigned'(i)) &&
            alloc_number_q[e] - alloc_number_q[sub_head_entry[i]] > 32'h8000_0000) begin
          start_oldest[i] = 1'b0;
        end
      end
      if (sub_finish[i]) entry_finish[sub_active_entry[i]] = 1'b1;
      if (sub_start[i]) entry_start[sub_head_entry[i]] = 1'b1;
    end
  end

  for (genvar i = 0; i < MRAM_SUBARRAYS; i++) begin : g_engine
    a_start_idle :
    assert property (sub_start[i] |-> !engine_busy_q[i])
    else $error("mramc: sub-array %0d started an entry before the last one finished", i);

    a_start_queued :
    assert property (sub_start[i] |-> wq_valid_q[sub_head_entry[i]] &&
                     wq_state_q[sub_head_entry[i]] == ENTRY_QUEUED &&
                     wq_set_q[sub_head_entry[i]][SUB_W-1:0] == SUB_W'(unsigned'(i)))
    else
      $error(
          "mramc: sub-array %0d started entry %0d, which is not queued for it", i, sub_head_entry[i]
      );

    a_start_in_order :
    assert property (sub_start[i] |-> start_oldest[i])
    else
      $error("mramc: sub-array %0d started entry %0d ahead of an older one", i, sub_head_entry[i]);

    a_finish_started :
    assert property (sub_finish[i] |-> engine_busy_q[i] && sub_active_entry[i] == engine_entry_q[i])
    else $error("mramc: sub-array %0d finished an entry it did not start", i);

    // A restarted entry never frees or retires on the data it started with.
    a_restart_requeues :
    assert property (sub_finish[i] && wq_restart_q[sub_active_entry[i]] |->
                     sub_finish_kind[i] == FINISH_REQUEUE)
    else
      $error(
          "mramc: sub-array %0d ended restarted entry %0d without a requeue", i, sub_active_entry[i]
      );

    a_requeue_stays_head :
    assert property (sub_finish[i] && sub_finish_kind[i] == FINISH_REQUEUE |-> !sub_queue_pop[i])
    else $error("mramc: sub-array %0d dropped a requeued entry from its order", i);
  end

  // MERGES AND RESTARTS
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    a_merge_kept :
    assert property (wr_in_valid_q && wr_hit[e] |=> wq_valid_q[e] || $past(
        retire_fire && retire_entry_q == ENTRY_W'(unsigned'(e))
    ))
    else $error("mramc: entry %0d dropped after a write merged into it", e);

    a_merge_restarts :
    assert property (wr_in_valid_q && wr_hit[e] && !entry_finish[e] &&
                     (wq_state_q[e] == ENTRY_ACTIVE || entry_start[e]) |=> wq_restart_q[e])
    else $error("mramc: write merged into active entry %0d without a restart", e);

    a_merge_at_free :
    assert property (wr_in_valid_q && wr_hit[e] && entry_finish[e] |=>
                     wq_valid_q[e] && wq_state_q[e] != ENTRY_ACTIVE)
    else $error("mramc: write merged into entry %0d as it finished was not queued again", e);
  end

  // READ AND RETIREMENT DATA
  // A read returns the newest line accepted for its row in an earlier cycle, whether it is
  // forwarded from the queue or read from the array, and a retirement hands over the newest
  // line accepted before it. Rows with no accepted write, rows retired since, and
  // uncorrectable returns are not compared. A reset drops the queue, so it forgets every row.
  localparam int ROW_KEYS = 1 << (SET_W + MRAM_WAY_W);
  localparam int TAGS = 1 << TAG_W;

  logic [LINE_W-1:0] newest_q      [ROW_KEYS];
  logic              newest_known_q[ROW_KEYS];
  logic [LINE_W-1:0] read_expect_q [    TAGS];
  logic [  TAGS-1:0] read_known_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < ROW_KEYS; k++) newest_known_q[k] <= 1'b0;
      read_known_q <= '0;
    end else begin
      if (rsp_valid) read_known_q[rsp_tag] <= 1'b0;
      if (rd_valid) begin
        read_known_q[rd_tag]  <= newest_known_q[{rd_set, rd_way}];
        read_expect_q[rd_tag] <= newest_q[{rd_set, rd_way}];
      end
      if (retire_valid && retire_ready) newest_known_q[{retire_set, retire_way}] <= 1'b0;
      if (wr_valid) begin
        newest_known_q[{wr_set, wr_way}] <= 1'b1;
        newest_q[{wr_set, wr_way}] <= wr_data;
      end
    end
  end

  // The comparisons are made outside the properties, because a property that indexes an array
  // makes the simulator sample the whole array every cycle (a megabyte per bank at full size).
  logic read_data_ok  /*verilator public_flat_rd*/;
  logic retire_known  /*verilator public_flat_rd*/;
  logic retire_data_ok  /*verilator public_flat_rd*/;

  assign read_data_ok = rsp_data == read_expect_q[rsp_tag];
  assign retire_known = newest_known_q[{retire_set, retire_way}];
  assign retire_data_ok = retire_data == newest_q[{retire_set, retire_way}];

  a_read_data :
  assert property (rsp_valid && read_known_q[rsp_tag] && rsp_status != ECC_UNCORRECTABLE |->
                   read_data_ok)
  else $error("mramc: read tag %0d did not return the newest line of its row", rsp_tag);

  a_retire_data :
  assert property (retire_valid && retire_ready |-> retire_known && retire_data_ok)
  else
    $error(
        "mramc: retirement of set %0d way %0d handed over a line other than the newest",
        retire_set,
        retire_way
    );

endmodule

`endif
