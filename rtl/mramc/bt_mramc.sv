// Per-bank MRAM controller with its write queue, read forwarding and retirement.
module bt_mramc
  import bt_pkg::*;
  import bt_mramc_pkg::*;
#(
    parameter int BANK  = 0,
    parameter int SETS  = 1024,
    parameter int TAG_W = 6
) (
    input logic           clk,
    input logic           rst_n,
          bt_mram_if.ctrl mram_if,

    // events, one-cycle pulses
    output logic [MRAM_SUBARRAYS-1:0] evt_write_o,
    output logic [MRAM_SUBARRAYS-1:0] evt_skip_o,
    output logic [MRAM_SUBARRAYS-1:0] evt_verify_fail_o,
    output logic [MRAM_SUBARRAYS-1:0] evt_retire_o,
    output logic                      evt_forward_o,
    output logic                      evt_corrected_o,
    output logic                      evt_uncorrectable_o,
    output logic [MRAM_SUBARRAYS-1:0] evt_read_o  // macro line reads, compare reads included
);

  localparam int SET_W = $clog2(SETS);
  localparam int SUB_W = $clog2(MRAM_SUBARRAYS);
  localparam int ROWS = SETS / MRAM_SUBARRAYS * MRAM_WAYS;
  localparam int ROW_W = $clog2(ROWS);
  localparam int ENTRIES = MRAM_WQ_ENTRIES;
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int SLOTS = MRAM_RQ_ENTRIES;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int SPACE_W = $clog2(MRAM_WQ_ENTRIES + 1);
  localparam logic [SPACE_W-1:0] ENTRY_COUNT = SPACE_W'(unsigned'(ENTRIES));
  localparam logic [SPACE_W-1:0] SLOT_COUNT = SPACE_W'(unsigned'(SLOTS));

  if (SETS < 2 * MRAM_SUBARRAYS || (1 << SET_W) != SETS) begin : g_sets_error
    $error("bt_mramc: SETS must be a power of two and at least 8");
  end
  if (MRAM_RQ_ENTRIES != MRAM_WQ_ENTRIES) begin : g_space_error
    $error("bt_mramc: rd_space shares the write-queue space width");
  end

  // row = set[SET_W-1:2] * 12 + way
  function automatic logic [ROW_W-1:0] row_of(input logic [SET_W-1:0] set,
                                              input logic [MRAM_WAY_W-1:0] way);
    logic [ROW_W-1:0] group;
    group = ROW_W'(set >> SUB_W);
    return (group << 3) + (group << 2) + ROW_W'(way);
  endfunction

  // ACCEPT STAGE
  logic                    rd_in_valid_q;
  logic [       SET_W-1:0] rd_in_set_q;
  logic [  MRAM_WAY_W-1:0] rd_in_way_q;
  logic [       TAG_W-1:0] rd_in_tag_q;
  logic                    wr_in_valid_q;
  logic [       SET_W-1:0] wr_in_set_q;
  logic [  MRAM_WAY_W-1:0] wr_in_way_q;
  logic [      LINE_W-1:0] wr_in_data_q;
  logic                    wr_in_full_q;
  logic [MRAM_CHECK_W-1:0] wr_in_check;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_in_valid_q <= 1'b0;
      wr_in_valid_q <= 1'b0;
    end else begin
      rd_in_valid_q <= mram_if.rd_valid;
      wr_in_valid_q <= mram_if.wr_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mram_if.rd_valid) begin
      rd_in_set_q <= mram_if.rd_set;
      rd_in_way_q <= mram_if.rd_way;
      rd_in_tag_q <= mram_if.rd_tag;
    end
    if (mram_if.wr_valid) begin
      wr_in_set_q  <= mram_if.wr_set;
      wr_in_way_q  <= mram_if.wr_way;
      wr_in_data_q <= mram_if.wr_data;
      wr_in_full_q <= mram_if.wr_full;
    end
  end

  bt_ecc_bch_enc u_encoder (
      .data_i (wr_in_data_q),
      .check_o(wr_in_check)
  );

  // WRITE QUEUE
  logic                          wq_valid_q   [ENTRIES];
  entry_state_e                  wq_state_q   [ENTRIES];
  logic         [     SET_W-1:0] wq_set_q     [ENTRIES];
  logic         [MRAM_WAY_W-1:0] wq_way_q     [ENTRIES];
  logic                          wq_full_q    [ENTRIES];  // write every word, no compare
  logic                          wq_restart_q [ENTRIES];  // newer data arrived after the start
  logic         [MRAM_ROW_W-1:0] wq_data_q    [ENTRIES];  // {check, data}

  logic         [   ENTRIES-1:0] wr_hit;
  logic         [   ENTRIES-1:0] rd_hit;
  logic                          wr_alloc;
  logic         [   ENTRY_W-1:0] alloc_entry;
  logic                          alloc_found;
  logic         [   ENTRY_W-1:0] rd_hit_entry;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      wr_hit[e] = wq_valid_q[e] && wq_set_q[e] == wr_in_set_q && wq_way_q[e] == wr_in_way_q;
      rd_hit[e] = wq_valid_q[e] && wq_set_q[e] == rd_in_set_q && wq_way_q[e] == rd_in_way_q;
    end
  end

  assign wr_alloc = wr_in_valid_q && wr_hit == '0;

  always_comb begin
    alloc_found  = 1'b0;
    alloc_entry  = '0;
    rd_hit_entry = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!wq_valid_q[e]) begin
        alloc_found = 1'b1;
        alloc_entry = ENTRY_W'(unsigned'(e));
      end
      if (rd_hit[e]) rd_hit_entry = ENTRY_W'(unsigned'(e));
    end
  end

  // SUB-ARRAYS
  logic                     sub_busy         [MRAM_SUBARRAYS];
  logic                     sub_urgent       [MRAM_SUBARRAYS];
  logic                     sub_read_issue   [MRAM_SUBARRAYS];
  logic                     sub_compare_issue[MRAM_SUBARRAYS];
  logic    [     ROW_W-1:0] sub_read_row     [MRAM_SUBARRAYS];
  logic    [    SLOT_W-1:0] sub_read_slot    [MRAM_SUBARRAYS];
  logic                     sub_reads_waiting[MRAM_SUBARRAYS];
  logic                     sub_return_valid [MRAM_SUBARRAYS];
  logic    [    SLOT_W-1:0] sub_return_slot  [MRAM_SUBARRAYS];
  logic    [MRAM_ROW_W-1:0] sub_return_data  [MRAM_SUBARRAYS];
  logic                     sub_head_valid   [MRAM_SUBARRAYS];
  logic    [   ENTRY_W-1:0] sub_head_entry   [MRAM_SUBARRAYS];
  logic                     sub_start        [MRAM_SUBARRAYS];
  logic    [   ENTRY_W-1:0] sub_active_entry [MRAM_SUBARRAYS];
  logic                     sub_restart      [MRAM_SUBARRAYS];
  logic                     sub_finish       [MRAM_SUBARRAYS];
  finish_e                  sub_finish_kind  [MRAM_SUBARRAYS];
  logic                     sub_finish_failed[MRAM_SUBARRAYS];
  logic                     sub_queue_empty  [MRAM_SUBARRAYS];
  logic                     sub_queue_pop    [MRAM_SUBARRAYS];
  logic                     sub_active_merge [MRAM_SUBARRAYS];

  // Entries join their sub-array's queue when allocated and leave it when freed or retired,
  // so every sub-array works on its entries in arrival order.
  for (genvar s = 0; s < MRAM_SUBARRAYS; s++) begin : g_sub
    logic [ENTRY_W-1:0] head;

    bt_mramc_fifo #(
        .DEPTH(ENTRIES),
        .WIDTH(ENTRY_W)
    ) u_write_order (
        .clk        (clk),
        .rst_n      (rst_n),
        .push_i     (wr_alloc && wr_in_set_q[SUB_W-1:0] == SUB_W'(unsigned'(s))),
        .push_data_i(alloc_entry),
        .pop_i      (sub_queue_pop[s]),
        .empty_o    (sub_queue_empty[s]),
        .head_o     (head)
    );

    assign sub_head_entry[s] = head;
    assign sub_head_valid[s] = !sub_queue_empty[s] && wq_state_q[head] == ENTRY_QUEUED;
    assign sub_restart[s] = wq_restart_q[sub_active_entry[s]];
    assign sub_active_merge[s] = wr_in_valid_q && wr_hit[sub_active_entry[s]];
    assign sub_queue_pop[s] = sub_finish[s] && (sub_finish_kind[s] == FINISH_RETIRE ||
        (sub_finish_kind[s] == FINISH_FREE && !sub_active_merge[s]));

    bt_mramc_subarray #(
        .ROWS    (ROWS),
        .INSTANCE(BANK * 8 + s),
        .ENTRY_W (ENTRY_W),
        .SLOT_W  (SLOT_W)
    ) u_subarray (
        .clk            (clk),
        .rst_n          (rst_n),
        .read_issue_i   (sub_read_issue[s]),
        .read_row_i     (sub_read_row[s]),
        .read_slot_i    (sub_read_slot[s]),
        .reads_waiting_i(sub_reads_waiting[s]),
        .busy_o         (sub_busy[s]),
        .write_urgent_o (sub_urgent[s]),
        .return_valid_o (sub_return_valid[s]),
        .return_slot_o  (sub_return_slot[s]),
        .return_data_o  (sub_return_data[s]),
        .head_valid_i   (sub_head_valid[s]),
        .head_entry_i   (head),
        .head_row_i     (row_of(wq_set_q[head], wq_way_q[head])),
        .head_data_i    (wq_data_q[head]),
        .head_full_i    (wq_full_q[head]),
        .restart_i      (sub_restart[s]),
        .retry_limit_i  (mram_if.retry_limit),
        .start_o        (sub_start[s]),
        .active_entry_o (sub_active_entry[s]),
        .finish_o       (sub_finish[s]),
        .finish_kind_o  (sub_finish_kind[s]),
        .finish_failed_o(sub_finish_failed[s]),
        .write_issue_o  (evt_write_o[s]),
        .compare_issue_o(sub_compare_issue[s]),
        .skip_o         (evt_skip_o[s]),
        .verify_fail_o  (evt_verify_fail_o[s]),
        .retire_o       (evt_retire_o[s])
    );
  end

  // ENTRY UPDATE
  // A write that meets its row's entry after the engine took the data marks it for a
  // restart, and one that lands as the entry frees keeps the entry alive, so the newest
  // line always reaches the array.
  logic               retire_valid_q;
  logic [ENTRY_W-1:0] retire_entry_q;
  logic               retire_fire;
  logic [ENTRIES-1:0] valid_next;

  assign retire_fire = retire_valid_q && mram_if.retire_ready;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      logic [SUB_W-1:0] sub;
      logic             finish;
      sub = wq_set_q[e][SUB_W-1:0];
      finish = sub_finish[sub] && sub_active_entry[sub] == ENTRY_W'(unsigned'(e));
      valid_next[e] = wq_valid_q[e];
      if (wr_alloc && alloc_entry == ENTRY_W'(unsigned'(e))) begin
        valid_next[e] = 1'b1;
      end else if (finish && sub_finish_kind[sub] == FINISH_FREE &&
                   !(wr_in_valid_q && wr_hit[e])) begin
        valid_next[e] = 1'b0;
      end else if (retire_fire && retire_entry_q == ENTRY_W'(unsigned'(e))) begin
        valid_next[e] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      logic [SUB_W-1:0] sub;
      logic             finish;
      logic             hit;
      logic             started;
      sub = wq_set_q[e][SUB_W-1:0];
      finish = sub_finish[sub] && sub_active_entry[sub] == ENTRY_W'(unsigned'(e));
      hit = wr_in_valid_q && wr_hit[e];
      started = sub_start[sub] && sub_head_entry[sub] == ENTRY_W'(unsigned'(e));
      if (!rst_n) begin
        wq_valid_q[e]   <= 1'b0;
        wq_state_q[e]   <= ENTRY_QUEUED;
        wq_restart_q[e] <= 1'b0;
        wq_full_q[e]    <= 1'b0;
      end else begin
        wq_valid_q[e] <= valid_next[e];
        if (wr_alloc && alloc_entry == ENTRY_W'(unsigned'(e))) begin
          wq_state_q[e]   <= ENTRY_QUEUED;
          wq_restart_q[e] <= 1'b0;
          wq_full_q[e]    <= wr_in_full_q;
        end else if (finish) begin
          case (sub_finish_kind[sub])
            FINISH_FREE, FINISH_REQUEUE: begin
              wq_state_q[e]   <= ENTRY_QUEUED;
              wq_restart_q[e] <= 1'b0;
              wq_full_q[e]    <= wq_full_q[e] || sub_finish_failed[sub] || (hit && wr_in_full_q);
            end
            FINISH_RETIRE: begin
              wq_state_q[e] <= ENTRY_RETIRE;
            end
            default: ;
          endcase
        end else if (started) begin
          wq_state_q[e] <= ENTRY_ACTIVE;
          if (hit) begin
            wq_restart_q[e] <= 1'b1;
            wq_full_q[e]    <= wq_full_q[e] || wr_in_full_q;
          end
        end else if (hit) begin
          wq_full_q[e] <= wq_full_q[e] || wr_in_full_q;
          if (wq_state_q[e] == ENTRY_ACTIVE) wq_restart_q[e] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if ((wr_alloc && alloc_entry == ENTRY_W'(unsigned'(e))) || (wr_in_valid_q && wr_hit[e])) begin
        wq_set_q[e]  <= wr_in_set_q;
        wq_way_q[e]  <= wr_in_way_q;
        wq_data_q[e] <= {wr_in_check, wr_in_data_q};
      end
    end
  end

  // OCCUPANCY AND SPACE
  // Spaces are registered and count this cycle's push, so a push shows one cycle later.
  logic [SPACE_W-1:0] occupancy_next;
  logic [SPACE_W-1:0] occupancy_q;
  logic               over_threshold_q;
  logic [SPACE_W-1:0] wr_space_q;
  logic [SPACE_W-1:0] rd_space_q;

  always_comb begin
    occupancy_next = '0;
    for (int e = 0; e < ENTRIES; e++) occupancy_next += SPACE_W'(valid_next[e]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy_q      <= '0;
      over_threshold_q <= 1'b0;
      wr_space_q       <= ENTRY_COUNT;
      rd_space_q       <= SLOT_COUNT;
    end else begin
      occupancy_q      <= occupancy_next;
      over_threshold_q <= occupancy_next >= mram_if.threshold;
      wr_space_q       <= ENTRY_COUNT - occupancy_next - SPACE_W'(mram_if.wr_valid);
      rd_space_q       <= rd_space_q - SPACE_W'(mram_if.rd_valid) + SPACE_W'(mram_if.rsp_valid);
    end
  end

  // Both spaces read zero in reset and are full in the first cycle after it.
  assign mram_if.rd_space = rst_n ? rd_space_q : '0;
  assign mram_if.wr_space = rst_n ? wr_space_q : '0;
  assign mram_if.occupancy = occupancy_q;
  assign mram_if.over_threshold = over_threshold_q;

  // READ SLOTS
  logic                  slot_valid_q   [SLOTS];
  logic [     TAG_W-1:0] slot_tag_q     [SLOTS];
  logic [     ROW_W-1:0] slot_row_q     [SLOTS];
  logic                  slot_stored_q  [SLOTS];  // raw row waiting for the decoder
  logic                  slot_forward_q [SLOTS];  // queue data waiting for the response port
  logic [MRAM_ROW_W-1:0] slot_data_q    [SLOTS];

  logic [    SLOT_W-1:0] new_slot;
  logic                  new_slot_found;
  logic                  rd_forward;
  logic                  rd_to_array;
  logic [     SUB_W-1:0] rd_in_sub;
  logic [     ROW_W-1:0] rd_in_row;

  always_comb begin
    new_slot_found = 1'b0;
    new_slot = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (!slot_valid_q[i]) begin
        new_slot_found = 1'b1;
        new_slot = SLOT_W'(unsigned'(i));
      end
    end
  end

  // A read that finds its row queued copies the entry now, so later merges stay hidden. A
  // read that misses reaches the array first, as a sub-array starts no write while a read waits.
  assign rd_forward  = rd_in_valid_q && rd_hit != '0;
  assign rd_to_array = rd_in_valid_q && rd_hit == '0;
  assign rd_in_sub   = rd_in_set_q[SUB_W-1:0];
  assign rd_in_row   = row_of(rd_in_set_q, rd_in_way_q);

  // READ ISSUE
  // One array read per cycle over all sub-arrays, so returns reach the decoder one at a time.
  logic               read_queue_empty[MRAM_SUBARRAYS];
  logic [ SLOT_W-1:0] read_queue_head [MRAM_SUBARRAYS];
  logic               read_queue_pop  [MRAM_SUBARRAYS];
  logic               read_queue_push [MRAM_SUBARRAYS];
  logic [  SUB_W-1:0] issue_pointer_q;
  logic               queued_issue;
  logic [  SUB_W-1:0] queued_sub;
  logic               direct_issue;
  logic [SPACE_W-1:0] read_count_q    [MRAM_SUBARRAYS];
  logic [SPACE_W-1:0] ahead_q         [MRAM_SUBARRAYS];  // reads queued before the write aged
  logic               read_open       [MRAM_SUBARRAYS];

  // WRITE AGE
  // While a sub-array's write command is aged, only the reads that were queued when it aged
  // still issue, then the write takes the macro. A read of the same row as the write can only
  // be among those, because later reads of that row are forwarded from the queue, so every
  // read still returns the row as it was at its acceptance.
  for (genvar s = 0; s < MRAM_SUBARRAYS; s++) begin : g_write_age
    assign read_open[s] = !sub_busy[s] && (!sub_urgent[s] || ahead_q[s] != '0);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_count_q[s] <= '0;
        ahead_q[s]      <= '0;
      end else begin
        read_count_q[s] <= read_count_q[s] + SPACE_W'(read_queue_push[s]) -
            SPACE_W'(read_queue_pop[s]);
        if (!sub_urgent[s]) begin
          ahead_q[s] <= read_count_q[s] + SPACE_W'(read_queue_push[s]) -
              SPACE_W'(read_queue_pop[s]);
        end else begin
          ahead_q[s] <= ahead_q[s] - SPACE_W'(read_queue_pop[s]);
        end
      end
    end
  end

  always_comb begin
    queued_issue = 1'b0;
    queued_sub   = '0;
    for (int k = MRAM_SUBARRAYS - 1; k >= 0; k--) begin
      logic [SUB_W-1:0] s;
      s = issue_pointer_q + SUB_W'(unsigned'(k));
      if (!read_queue_empty[s] && read_open[s]) begin
        queued_issue = 1'b1;
        queued_sub   = s;
      end
    end
    direct_issue = rd_to_array && !queued_issue && read_queue_empty[rd_in_sub] &&
        !sub_busy[rd_in_sub] && !sub_urgent[rd_in_sub];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_pointer_q <= '0;
    end else if (queued_issue) begin
      issue_pointer_q <= queued_sub + 1'b1;
    end
  end

  for (genvar s = 0; s < MRAM_SUBARRAYS; s++) begin : g_read_queue
    assign read_queue_pop[s]  = queued_issue && queued_sub == SUB_W'(unsigned'(s));
    assign read_queue_push[s] = rd_to_array && !direct_issue && rd_in_sub == SUB_W'(unsigned'(s));

    bt_mramc_fifo #(
        .DEPTH(SLOTS),
        .WIDTH(SLOT_W)
    ) u_read_queue (
        .clk        (clk),
        .rst_n      (rst_n),
        .push_i     (read_queue_push[s]),
        .push_data_i(new_slot),
        .pop_i      (read_queue_pop[s]),
        .empty_o    (read_queue_empty[s]),
        .head_o     (read_queue_head[s])
    );

    assign sub_read_issue[s] = read_queue_pop[s] || (direct_issue && rd_in_sub == SUB_W'(unsigned'(s)));
    assign sub_read_slot[s] = read_queue_pop[s] ? read_queue_head[s] : new_slot;
    assign sub_read_row[s] = read_queue_pop[s] ? slot_row_q[read_queue_head[s]] : rd_in_row;
    assign sub_reads_waiting[s] = sub_urgent[s] ? ahead_q[s] != '0 :
        !read_queue_empty[s] || (rd_to_array && rd_in_sub == SUB_W'(unsigned'(s)));
  end

  // DECODE
  // Rows parked in a slot go first. A live return goes straight in when nothing is
  // parked and the decoder is ready, which gives the 15-cycle unloaded read.
  logic                  live_valid;
  logic [    SLOT_W-1:0] live_slot;
  logic [MRAM_ROW_W-1:0] live_data;
  logic                  stored_any;
  logic [    SLOT_W-1:0] stored_slot;
  logic                  dec_in_valid;
  logic                  dec_in_ready;
  logic [    SLOT_W-1:0] dec_in_tag;
  logic [MRAM_ROW_W-1:0] dec_in_row;
  logic                  live_parked;
  logic                  dec_out_valid;
  logic [    SLOT_W-1:0] dec_out_tag;
  logic [    LINE_W-1:0] dec_out_data;
  logic [           1:0] dec_out_status;
  logic [           1:0] dec_out_errors;  // checked against the status by the bound checker
  logic [          15:0] dec_out_syndrome;

  always_comb begin
    live_valid = 1'b0;
    live_slot  = '0;
    live_data  = sub_return_data[0];
    for (int s = MRAM_SUBARRAYS - 1; s >= 0; s--) begin
      if (sub_return_valid[s]) begin
        live_valid = 1'b1;
        live_slot  = sub_return_slot[s];
        live_data  = sub_return_data[s];
      end
    end
    stored_any  = 1'b0;
    stored_slot = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (slot_stored_q[i]) begin
        stored_any  = 1'b1;
        stored_slot = SLOT_W'(unsigned'(i));
      end
    end
  end

  assign dec_in_valid = stored_any || live_valid;
  assign dec_in_tag   = stored_any ? stored_slot : live_slot;
  assign dec_in_row   = stored_any ? slot_data_q[stored_slot] : live_data;
  assign live_parked  = live_valid && (stored_any || !dec_in_ready);

  bt_ecc_bch_dec #(
      .TAG_W(SLOT_W)
  ) u_decoder (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid_i    (dec_in_valid),
      .in_ready_o    (dec_in_ready),
      .in_tag_i      (dec_in_tag),
      .in_data_i     (dec_in_row[LINE_W-1:0]),
      .in_check_i    (dec_in_row[LINE_W+:MRAM_CHECK_W]),
      .out_valid_o   (dec_out_valid),
      .out_tag_o     (dec_out_tag),
      .out_data_o    (dec_out_data),
      .out_status_o  (dec_out_status),
      .out_errors_o  (dec_out_errors),
      .out_syndrome_o(dec_out_syndrome)
  );

  // RESPONSE
  // The decoder has no back-pressure, so forwarded lines take the free cycles.
  logic              forward_any;
  logic [SLOT_W-1:0] forward_slot;
  logic              forward_send;
  logic [SLOT_W-1:0] rsp_slot;

  always_comb begin
    forward_any  = 1'b0;
    forward_slot = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (slot_forward_q[i]) begin
        forward_any  = 1'b1;
        forward_slot = SLOT_W'(unsigned'(i));
      end
    end
  end

  assign forward_send = forward_any && !dec_out_valid;
  assign rsp_slot = dec_out_valid ? dec_out_tag : forward_slot;

  assign mram_if.rsp_valid = dec_out_valid || forward_any;
  assign mram_if.rsp_tag = slot_tag_q[rsp_slot];
  assign mram_if.rsp_data = dec_out_valid ? dec_out_data : slot_data_q[forward_slot][LINE_W-1:0];
  assign mram_if.rsp_status = dec_out_valid ? ecc_status_e'(dec_out_status) : ECC_CLEAN;
  assign mram_if.rsp_syndrome = dec_out_valid ? dec_out_syndrome : '0;

  // SLOT UPDATE
  always_ff @(posedge clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      if (!rst_n) begin
        slot_valid_q[i]   <= 1'b0;
        slot_stored_q[i]  <= 1'b0;
        slot_forward_q[i] <= 1'b0;
      end else begin
        if (rd_in_valid_q && new_slot == SLOT_W'(unsigned'(i))) begin
          slot_valid_q[i]   <= 1'b1;
          slot_forward_q[i] <= rd_forward;
        end else begin
          if (mram_if.rsp_valid && rsp_slot == SLOT_W'(unsigned'(i))) slot_valid_q[i] <= 1'b0;
          if (forward_send && forward_slot == SLOT_W'(unsigned'(i))) slot_forward_q[i] <= 1'b0;
        end
        if (live_parked && live_slot == SLOT_W'(unsigned'(i))) begin
          slot_stored_q[i] <= 1'b1;
        end else if (stored_any && dec_in_ready && stored_slot == SLOT_W'(unsigned'(i))) begin
          slot_stored_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      if (rd_in_valid_q && new_slot == SLOT_W'(unsigned'(i))) begin
        slot_tag_q[i] <= rd_in_tag_q;
        slot_row_q[i] <= rd_in_row;
      end
      if (rd_forward && new_slot == SLOT_W'(unsigned'(i))) begin
        slot_data_q[i] <= wq_data_q[rd_hit_entry];
      end else if (live_parked && live_slot == SLOT_W'(unsigned'(i))) begin
        slot_data_q[i] <= live_data;
      end
    end
  end

  // RETIREMENT
  logic [ENTRIES-1:0] retire_waiting;
  logic               retire_any;
  logic [ENTRY_W-1:0] retire_pick;

  always_comb begin
    retire_any  = 1'b0;
    retire_pick = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      retire_waiting[e] = wq_valid_q[e] && wq_state_q[e] == ENTRY_RETIRE;
      if (retire_waiting[e]) begin
        retire_any  = 1'b1;
        retire_pick = ENTRY_W'(unsigned'(e));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_valid_q <= 1'b0;
      retire_entry_q <= '0;
    end else if (retire_fire) begin
      retire_valid_q <= 1'b0;
    end else if (!retire_valid_q && retire_any) begin
      retire_valid_q <= 1'b1;
      retire_entry_q <= retire_pick;
    end
  end

  assign mram_if.retire_valid = retire_valid_q;
  assign mram_if.retire_set = wq_set_q[retire_entry_q];
  assign mram_if.retire_way = wq_way_q[retire_entry_q];
  // A write still in the accept stage is passed through, so the line handed over at the
  // handshake includes every write accepted before it.
  assign mram_if.retire_data = wr_in_valid_q && wr_hit[retire_entry_q] ? wr_in_data_q :
      wq_data_q[retire_entry_q][LINE_W-1:0];

  // EVENTS
  assign evt_forward_o = rd_forward;
  assign evt_corrected_o = dec_out_valid && dec_out_status == ECC_CORRECTED;
  assign evt_uncorrectable_o = dec_out_valid && dec_out_status == ECC_UNCORRECTABLE;

  for (genvar s = 0; s < MRAM_SUBARRAYS; s++) begin : g_read_event
    assign evt_read_o[s] = sub_read_issue[s] || sub_compare_issue[s];
  end

endmodule
