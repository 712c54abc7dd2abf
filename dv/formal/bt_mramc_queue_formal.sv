// Write-queue and queue-line port proofs of the MRAM controller bt_mramc.
module bt_mramc_queue_formal
  import bt_pkg::*;
  import bt_mramc_pkg::*;
(
    input logic       clk,
    input logic       rd_valid,
    input logic [2:0] rd_set,
    input logic [3:0] rd_way,
    input logic       wr_valid,
    input logic [2:0] wr_set,
    input logic [3:0] wr_way,
    input logic       wr_bit,
    input logic       wr_full,
    input logic       retire_ready,
    input logic [2:0] retry_limit,
    input logic [4:0] threshold
);

  localparam int SETS = 8;
  localparam int SET_W = 3;
  localparam int ENTRIES = MRAM_WQ_ENTRIES;
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int SUB_W = $clog2(MRAM_SUBARRAYS);
  localparam int READERS = MRAM_SUBARRAYS + 1;
  localparam int PORT_WAIT = MRAM_SUBARRAYS;  // cycles a start or retirement waits for its line
  localparam int WAYS = 1;  // rows are ways 0 to WAYS - 1 of every set
  localparam int KEYS = WAYS * SETS;
  localparam int KEY_W = $clog2(KEYS);
  localparam int SUB_ROWS = KEYS / MRAM_SUBARRAYS;

  // RESET
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  // UNIT
  // Data bits travel through the queue side by side under the same controls, so bit 0 stands
  // for all of them and the other bits are held at zero.
  bt_mram_if #(
      .SET_W(SET_W),
      .TAG_W(1)
  ) mram_if ();

  assign mram_if.rd_valid = rd_valid;
  assign mram_if.rd_set = rd_set;
  assign mram_if.rd_way = rd_way;
  assign mram_if.rd_tag = '0;
  assign mram_if.wr_valid = wr_valid;
  assign mram_if.wr_set = wr_set;
  assign mram_if.wr_way = wr_way;
  assign mram_if.wr_data = LINE_W'(wr_bit);
  assign mram_if.wr_full = wr_full;
  assign mram_if.retire_ready = retire_ready;
  assign mram_if.threshold = threshold;
  assign mram_if.retry_limit = retry_limit;

  bt_mramc #(
      .SETS (SETS),
      .TAG_W(1)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .bank_id            ('0),
      .mram_if            (mram_if.ctrl),
      .evt_write_o        (),
      .evt_skip_o         (),
      .evt_verify_fail_o  (),
      .evt_retire_o       (),
      .evt_forward_o      (),
      .evt_corrected_o    (),
      .evt_uncorrectable_o(),
      .evt_read_o         ()
  );

  // CONTRACT
  // The bank pushes only into space. The free read side issues only to a free macro and only
  // a read it counts as waiting, as bt_mramc_read does.
  always_comb begin
`ifndef PORT_WAIT_ONLY
    assume (rd_way < 4'(WAYS) && wr_way < 4'(WAYS));
`else
    assume (rd_way < 4'(MRAM_WAYS) && wr_way < 4'(MRAM_WAYS));
`endif
    assume (!rd_valid || mram_if.rd_space != '0);
    assume (!wr_valid || mram_if.wr_space != '0);
    for (int s = 0; s < MRAM_SUBARRAYS; s++) begin
      assume (!u_dut.sub_read_issue[s] || (u_dut.sub_reads_waiting[s] && !u_dut.sub_busy[s]));
    end
  end

`ifdef PORT_WAIT_ONLY
  // PORT WAIT
  // The queue copy goes to the five readers in turn. Each cycle a reader waits, the turn
  // passes at least one requester nearer to it.
  logic [2:0] start_wait_q[MRAM_SUBARRAYS];
  logic [2:0] retire_wait_q;
  logic [2:0] turn_distance[READERS];  // requesters ahead of each reader

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_wait_q <= '0;
      for (int s = 0; s < MRAM_SUBARRAYS; s++) start_wait_q[s] <= '0;
    end else begin
      retire_wait_q <= u_dut.retire_request && !u_dut.retire_load ? retire_wait_q + 1'b1 : '0;
      for (int s = 0; s < MRAM_SUBARRAYS; s++) begin
        start_wait_q[s] <= u_dut.sub_idle[s] && u_dut.sub_head_queued[s] && !u_dut.sub_start[s] ?
            start_wait_q[s] + 1'b1 : '0;
      end
    end
  end

  always_comb begin
    for (int r = 0; r < READERS; r++) begin
      turn_distance[r] = 3'(r) >= u_dut.reader_turn_q ? 3'(r) - u_dut.reader_turn_q :
          3'(r) + 3'(READERS) - u_dut.reader_turn_q;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (u_dut.reader_turn_q < 3'(READERS));
      for (int s = 0; s < MRAM_SUBARRAYS; s++) begin
        // an idle engine with a queued head starts within PORT_WAIT cycles
        assert (start_wait_q[s] <= 3'(PORT_WAIT));
        assert (start_wait_q[s] == '0 ||
                4'(start_wait_q[s]) + 4'(turn_distance[s]) <= 4'(PORT_WAIT));
      end
      // a retirement waiting to be raised gets the line within PORT_WAIT cycles
      assert (retire_wait_q <= 3'(PORT_WAIT));
      assert (retire_wait_q == '0 ||
              4'(retire_wait_q) + 4'(turn_distance[MRAM_SUBARRAYS]) <= 4'(PORT_WAIT));
    end
  end
`else
  // KEYS
  function automatic logic [KEY_W-1:0] key_of(input logic [SET_W-1:0] set,
                                              input logic [MRAM_WAY_W-1:0] way);
    return KEY_W'({way, set});
  endfunction

  logic [KEY_W-1:0] entry_key[ENTRIES];
  logic [SUB_W-1:0] entry_sub[ENTRIES];

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      entry_key[e] = key_of(u_dut.wq_set_q[e], u_dut.wq_way_q[e]);
      entry_sub[e] = u_dut.wq_set_q[e][SUB_W-1:0];
    end
  end

  // NEWEST LINE OF EACH ROW
  // Bit 0 of each row is followed at the port, after the accept stage and after the write
  // stage, which writes the line RAMs.
  logic [ KEYS-1:0] accepted_q;
  logic [ KEYS-1:0] passed_q;
  logic [ KEYS-1:0] stored_q;
  logic             in_valid_q;
  logic [KEY_W-1:0] in_key_q;
  logic             in_bit_q;
  logic             stage_valid_q;
  logic [KEY_W-1:0] stage_key_q;
  logic             stage_bit_q;
  logic             read_valid_q;
  logic [KEY_W-1:0] read_key_q;
  logic             expect_accept_q;  // bit 0 of the row as the read was accepted
  logic             expect_forward_q;
  logic             check_forward_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted_q      <= '0;
      passed_q        <= '0;
      stored_q        <= '0;
      in_valid_q      <= 1'b0;
      stage_valid_q   <= 1'b0;
      read_valid_q    <= 1'b0;
      check_forward_q <= 1'b0;
    end else begin
      if (wr_valid) accepted_q[key_of(wr_set, wr_way)] <= wr_bit;
      if (in_valid_q) passed_q[in_key_q] <= in_bit_q;
      if (stage_valid_q) stored_q[stage_key_q] <= stage_bit_q;
      in_valid_q      <= wr_valid;
      stage_valid_q   <= in_valid_q;
      read_valid_q    <= rd_valid;
      check_forward_q <= u_dut.line_forward;
    end
    in_key_q <= key_of(wr_set, wr_way);
    in_bit_q <= wr_bit;
    stage_key_q <= in_key_q;
    stage_bit_q <= in_bit_q;
    read_key_q <= key_of(rd_set, rd_way);
    expect_accept_q <= accepted_q[key_of(rd_set, rd_way)];
    expect_forward_q <= expect_accept_q;
  end

  // MERGES
  logic [ENTRIES-1:0] entry_finish;
  logic [ENTRIES-1:0] entry_start;
  logic [ENTRIES-1:0] merge;
  logic [ENTRIES-1:0] restart_due_q;
  logic [ENTRIES-1:0] merge_kept_q;
  logic [ENTRIES-1:0] merge_at_free_q;

  always_comb begin
    entry_finish = '0;
    entry_start  = '0;
    for (int s = 0; s < MRAM_SUBARRAYS; s++) begin
      if (u_dut.sub_finish[s]) entry_finish[u_dut.sub_active_entry[s]] = 1'b1;
      if (u_dut.sub_start[s]) entry_start[u_dut.sub_head_entry[s]] = 1'b1;
    end
    for (int e = 0; e < ENTRIES; e++) merge[e] = u_dut.wr_in_valid_q && u_dut.wr_hit[e];
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      restart_due_q[e] <= rst_n && merge[e] && !entry_finish[e] &&
          (u_dut.wq_state_q[e] == ENTRY_ACTIVE || entry_start[e]);
      merge_kept_q[e] <= rst_n && merge[e] &&
          !(u_dut.retire_fire && u_dut.retire_entry_q == ENTRY_W'(unsigned'(e)));
      merge_at_free_q[e] <= rst_n && merge[e] && entry_finish[e];
    end
  end

`ifdef WITH_ORDER
  // ALLOCATION ORDER
  // older_q[a][b] is set when entry a was allocated before entry b.
  logic [ENTRIES-1:0] older_q[ENTRIES];

  always_ff @(posedge clk) begin
    if (u_dut.wr_alloc) begin
      for (int e = 0; e < ENTRIES; e++) begin
        older_q[e][u_dut.alloc_entry] <= 1'b1;
        older_q[u_dut.alloc_entry][e] <= 1'b0;
      end
    end
  end
`endif

  // UNIT STATE
  logic [2:0] engine_state[MRAM_SUBARRAYS];
  logic [ENTRY_W-1:0] engine_entry[MRAM_SUBARRAYS];
  logic [ENTRY_W:0] order_count[MRAM_SUBARRAYS];
  logic [ENTRY_W-1:0] order_read[MRAM_SUBARRAYS];
  logic [ENTRY_W-1:0] order_write[MRAM_SUBARRAYS];
  logic [ENTRY_W-1:0] order_slot[MRAM_SUBARRAYS][ENTRIES];
  logic [ENTRIES-1:0] forward_bits;

  for (genvar s = 0; s < MRAM_SUBARRAYS; s++) begin : g_sub
    assign engine_state[s] = u_dut.g_sub[s].u_subarray.state_q;
    assign engine_entry[s] = u_dut.g_sub[s].u_subarray.active_entry_q;
    assign order_count[s]  = u_dut.g_sub[s].u_write_order.count_q;
    assign order_read[s]   = u_dut.g_sub[s].u_write_order.read_ptr_q;
    assign order_write[s]  = u_dut.g_sub[s].u_write_order.write_ptr_q;
    for (genvar i = 0; i < ENTRIES; i++) begin : g_slot
      assign order_slot[s][i] = u_dut.g_sub[s].u_write_order.storage_q[i];
    end
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_line
    assign forward_bits[e] = u_dut.u_forward_lines.memory[e][0];
  end

  // HELPER INVARIANTS
  // Entry control, the sub-array orders and the engines agree, and the line RAMs and stage
  // registers hold the newest bit of every queued row. The harness notes the order slot each
  // entry is pushed into, and an entry's place is its slot's distance from the read pointer.
  logic [ENTRY_W-1:0] order_place_q[ENTRIES];  // slot of each entry in its sub-array order
  logic [ENTRY_W:0] valid_count;
  logic [ENTRIES-1:0] queued;  // valid and not retiring, so held by its sub-array order
  logic [ENTRY_W-1:0] place[ENTRIES];  // 0 at the head
  logic [ENTRIES-1:0] in_order[MRAM_SUBARRAYS];  // slot holds an entry of the order

  always_ff @(posedge clk) begin
    if (u_dut.wr_alloc) begin
      order_place_q[u_dut.alloc_entry] <= order_write[u_dut.wr_in_set_q[SUB_W-1:0]];
    end
  end

  always_comb begin
    valid_count = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      valid_count += (ENTRY_W + 1)'(u_dut.wq_valid_q[e]);
      queued[e] = u_dut.wq_valid_q[e] && u_dut.wq_state_q[e] != ENTRY_RETIRE;
      place[e]  = order_place_q[e] - order_read[entry_sub[e]];
    end
    for (int s = 0; s < MRAM_SUBARRAYS; s++) begin
      for (int p = 0; p < ENTRIES; p++) begin
        in_order[s][p] = {1'b0, ENTRY_W'(unsigned'(p)) - order_read[s]} < order_count[s];
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // accept and write stages follow the port
      assert (u_dut.wr_in_valid_q == in_valid_q);
      assert (!in_valid_q || (key_of(
          u_dut.wr_in_set_q, u_dut.wr_in_way_q
      ) == in_key_q && u_dut.wr_in_way_q < 4'(WAYS) && u_dut.wr_in_data_q[0] == in_bit_q));
      assert (u_dut.write_stage_valid_q == stage_valid_q);
      assert (!stage_valid_q || u_dut.write_stage_row_q[0] == stage_bit_q);
      assert (u_dut.rd_in_valid_q == read_valid_q);
      assert (!read_valid_q || (key_of(
          u_dut.rd_in_set_q, u_dut.rd_in_way_q
      ) == read_key_q && u_dut.rd_in_way_q < 4'(WAYS)));
      assert (!read_valid_q || expect_accept_q == passed_q[read_key_q]);
      assert (!in_valid_q || accepted_q[in_key_q] == in_bit_q);
      assert (!stage_valid_q || passed_q[stage_key_q] == stage_bit_q);
      for (int k = 0; k < KEYS; k++) begin
        assert ((in_valid_q && in_key_q == KEY_W'(k)) || accepted_q[k] == passed_q[k]);
        assert ((stage_valid_q && stage_key_q == KEY_W'(k)) || passed_q[k] == stored_q[k]);
      end

      // entries
      assert (32'(u_dut.occupancy_q) == 32'(valid_count));
      assert (32'(u_dut.wr_space_q) + 32'(valid_count) + 32'(in_valid_q) == ENTRIES);
      assert (!u_dut.retire_valid_q || (u_dut.wq_valid_q[u_dut.retire_entry_q] &&
                                        u_dut.wq_state_q[u_dut.retire_entry_q] == ENTRY_RETIRE));
      for (int e = 0; e < ENTRIES; e++) begin
        assert (u_dut.wq_state_q[e] != entry_state_e'(2'd3));
        assert (!u_dut.wq_valid_q[e] || u_dut.wq_way_q[e] < 4'(WAYS));
        assert (!u_dut.wq_restart_q[e] || u_dut.wq_state_q[e] == ENTRY_ACTIVE);
        assert (u_dut.wq_state_q[e] != ENTRY_ACTIVE ||
                (u_dut.wq_valid_q[e] && engine_state[entry_sub[e]] != 3'd0 &&
                 engine_entry[entry_sub[e]] == ENTRY_W'(unsigned'(e))));
        assert (!u_dut.wq_valid_q[e] || (stage_valid_q && u_dut.write_stage_entry_q ==
                                         ENTRY_W'(unsigned'(e))) ||
                forward_bits[e] == stored_q[entry_key[e]]);
        assert (!(stage_valid_q && u_dut.wq_valid_q[e] && entry_key[e] == stage_key_q) ||
                u_dut.write_stage_entry_q == ENTRY_W'(unsigned'(e)));
        assert (!(stage_valid_q && u_dut.wq_valid_q[e] && u_dut.write_stage_entry_q ==
                  ENTRY_W'(unsigned'(e))) || entry_key[e] == stage_key_q);
        for (int f = 0; f < ENTRIES; f++) begin
          if (f != e) begin
            assert (!(u_dut.wq_valid_q[e] && u_dut.wq_valid_q[f]) || entry_key[e] != entry_key[f]);
`ifdef WITH_ORDER
            assert (!(u_dut.wq_valid_q[e] && u_dut.wq_valid_q[f]) ||
                    older_q[e][f] != older_q[f][e]);
            assert (!(queued[e] && queued[f] && entry_sub[e] == entry_sub[f]) ||
                    older_q[e][f] == (place[e] < place[f]));
`endif
          end
        end
      end

      // engines and sub-array orders
      for (int s = 0; s < MRAM_SUBARRAYS; s++) begin
        assert (engine_state[s] <= 3'd4);
        assert (engine_state[s] == 3'd0 ||
                (u_dut.wq_state_q[engine_entry[s]] == ENTRY_ACTIVE &&
                 order_count[s] != '0 && u_dut.sub_head_entry[s] == engine_entry[s]));
        assert (order_count[s] <= (ENTRY_W + 1)'(SUB_ROWS));
        assert (order_write[s] == order_read[s] + order_count[s][ENTRY_W-1:0]);
        for (int p = 0; p < ENTRIES; p++) begin
          assert (!in_order[s][p] || (queued[order_slot[s][p]] &&
                                      entry_sub[order_slot[s][p]] == SUB_W'(unsigned'(s)) &&
                                      order_place_q[order_slot[s][p]] == ENTRY_W'(unsigned'(p))));
        end
      end
      for (int e = 0; e < ENTRIES; e++) begin
        assert (!queued[e] || (order_slot[entry_sub[e]][order_place_q[e]] == ENTRY_W'(unsigned'(e))
                               && {1'b0, place[e]} < order_count[entry_sub[e]]));
      end
    end
  end

  // PROPERTIES
`ifdef WITH_ORDER
  logic [MRAM_SUBARRAYS-1:0] start_oldest;

  always_comb begin
    for (int s = 0; s < MRAM_SUBARRAYS; s++) begin
      start_oldest[s] = 1'b1;
      for (int e = 0; e < ENTRIES; e++) begin
        if (queued[e] && entry_sub[e] == SUB_W'(unsigned'(s)) &&
            older_q[e][u_dut.sub_head_entry[s]] &&
            ENTRY_W'(unsigned'(e)) != u_dut.sub_head_entry[s]) begin
          start_oldest[s] = 1'b0;
        end
      end
    end
  end
`endif

  always_comb begin
    if (rst_n) begin
      // a forwarded read returns the entry as it was when the read was accepted
      assert (!check_forward_q || u_dut.forward_row[0] == expect_forward_q);
      for (int e = 0; e < ENTRIES; e++) begin
        // a merge into an active entry, or one that starts in its cycle, marks it for a restart
        assert (!restart_due_q[e] || u_dut.wq_restart_q[e]);
        // a merge keeps its entry, unless the retirement hands the line over in that cycle
        assert (!merge_kept_q[e] || u_dut.wq_valid_q[e]);
        // a merge into an entry as it finishes leaves it queued again
        assert (!merge_at_free_q[e] ||
                (u_dut.wq_valid_q[e] && u_dut.wq_state_q[e] != ENTRY_ACTIVE));
      end
      for (int s = 0; s < MRAM_SUBARRAYS; s++) begin
        // a restarted entry ends its attempt with a requeue and stays at the head
        assert (!(u_dut.sub_finish[s] && u_dut.wq_restart_q[u_dut.sub_active_entry[s]]) ||
                u_dut.sub_finish_kind[s] == FINISH_REQUEUE);
        assert (!(u_dut.sub_finish[s] && u_dut.sub_finish_kind[s] == FINISH_REQUEUE) ||
                !u_dut.sub_queue_pop[s]);
        // an engine starts the head of its own sub-array's order, and only when free
        assert (!u_dut.sub_start[s] ||
                (engine_state[s] == 3'd0 && u_dut.wq_valid_q[u_dut.sub_head_entry[s]] &&
                 u_dut.wq_state_q[u_dut.sub_head_entry[s]] == ENTRY_QUEUED &&
                 entry_sub[u_dut.sub_head_entry[s]] == SUB_W'(unsigned'(s))));
        // an engine finishes only while it holds an entry
        assert (!u_dut.sub_finish[s] || engine_state[s] != 3'd0);
`ifdef WITH_ORDER
        // an engine starts the oldest queued entry of its sub-array
        assert (!u_dut.sub_start[s] || start_oldest[s]);
`endif
      end
    end
  end
`endif

endmodule
