// Per-bank MRAM controller with its write queue, read forwarding and retirement.
module bt_mramc
  import bt_pkg::*;
  import bt_mramc_pkg::*;
#(
    parameter int SETS  = 1024,
    parameter int TAG_W = 6
) (
    input logic              clk,
    input logic              rst_n,
    input logic [BANK_W-1:0] bank_id,  // constant, tied off in bt_l2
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
  localparam int READERS = MRAM_SUBARRAYS + 1;  // queue-copy requesters, the last is the retirement
  localparam int READER_W = $clog2(READERS);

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

  logic         [   ENTRIES-1:0] wr_hit;
  logic         [   ENTRIES-1:0] rd_hit;
  logic                          wr_alloc;
  logic         [   ENTRY_W-1:0] alloc_entry;
  logic                          alloc_found;
  logic         [   ENTRY_W-1:0] rd_hit_entry;
  logic         [   ENTRIES-1:0] rd_hit_first;  // one-hot form of rd_hit_entry
  logic         [   ENTRY_W-1:0] wr_hit_entry;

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
    wr_hit_entry = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!wq_valid_q[e]) begin
        alloc_found = 1'b1;
        alloc_entry = ENTRY_W'(unsigned'(e));
      end
      if (rd_hit[e]) rd_hit_entry = ENTRY_W'(unsigned'(e));
      if (wr_hit[e]) wr_hit_entry = ENTRY_W'(unsigned'(e));
    end
  end

  always_comb begin
    logic [ENTRIES-1:0] below;
    below = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      rd_hit_first[e] = rd_hit[e] && (rd_hit & below) == '0;
      below[e] = 1'b1;
    end
  end

  // QUEUE LINES
  // Each accepted write goes to a stage register and reaches the RAM row of its entry in the
  // next cycle, so a reader always finds the entry as it was before this cycle's accept stage.
  // The lines are kept twice. The forward copy is read by forwarded reads alone, so a read that
  // hits the queue never waits, and the queue copy is shared by the retirement request and the
  // engine starts in turn. A read of the row being written takes the stage register instead,
  // because the register-file macros leave a same-row read and write undefined.
  logic                  write_stage_valid_q;
  logic [   ENTRY_W-1:0] write_stage_entry_q;
  logic [   ENTRIES-1:0] write_stage_select;
  logic [MRAM_ROW_W-1:0] write_stage_row_q;
  logic                  line_bypass_row_load;
  logic [MRAM_ROW_W-1:0] line_bypass_row_q;

  logic                  line_forward;
  logic                  forward_bypass;
  logic                  forward_ram_read;
  logic                  forward_bypass_q;
  logic [MRAM_ROW_W-1:0] forward_ram_row;
  logic [MRAM_ROW_W-1:0] forward_row;  // the entry forwarded last cycle

  logic                  line_read;
  logic [   READERS-1:0] reader_grant;  // one-hot
  logic [   READERS-1:0] reader_bypass;
  logic [   ENTRY_W-1:0] line_read_entry;
  logic                  line_bypass;
  logic                  line_ram_read;
  logic                  line_bypass_q;
  logic [MRAM_ROW_W-1:0] line_ram_row;
  logic [MRAM_ROW_W-1:0] line_read_row;  // the entry read last cycle

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_stage_valid_q <= 1'b0;
      line_bypass_q       <= 1'b0;
      forward_bypass_q    <= 1'b0;
    end else begin
      write_stage_valid_q <= wr_in_valid_q;
      line_bypass_q       <= line_bypass;
      forward_bypass_q    <= forward_bypass;
    end
  end

  // Both ports bypass the same stage register, so one copy serves both.
  assign line_bypass_row_load = line_bypass || forward_bypass;

  always_ff @(posedge clk) begin
    if (wr_in_valid_q) begin
      write_stage_entry_q <= wr_alloc ? alloc_entry : wr_hit_entry;
      write_stage_row_q   <= {wr_in_check, wr_in_data_q};
    end
    if (line_bypass_row_load) line_bypass_row_q <= write_stage_row_q;
  end

  // Both bypass decisions work on one-hot selects, and the queue copy compares every
  // requester's entry with the stage in parallel with the grant. This keeps the entry mux and the
  // encoded compare off the read enables, each of which drives 12 tiles.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      write_stage_select[e] = write_stage_entry_q == ENTRY_W'(unsigned'(e));
    end
  end

  // forward copy
  assign forward_bypass = line_forward && write_stage_valid_q &&
      (rd_hit_first & write_stage_select) != '0;
  assign forward_ram_read = line_forward && !forward_bypass;

  bt_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(MRAM_ROW_W)
  ) u_forward_lines (
      .clk      (clk),
      .rd_en_i  (forward_ram_read),
      .rd_addr_i(rd_hit_entry),
      .rd_data_o(forward_ram_row),
      .wr_en_i  (write_stage_valid_q),
      .wr_addr_i(write_stage_entry_q),
      .wr_data_i(write_stage_row_q)
  );

  assign forward_row = forward_bypass_q ? line_bypass_row_q : forward_ram_row;

  // queue copy
  assign line_bypass = (reader_grant & reader_bypass) != '0;
  assign line_ram_read = (reader_grant & ~reader_bypass) != '0;

  bt_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(MRAM_ROW_W)
  ) u_queue_lines (
      .clk      (clk),
      .rd_en_i  (line_ram_read),
      .rd_addr_i(line_read_entry),
      .rd_data_o(line_ram_row),
      .wr_en_i  (write_stage_valid_q),
      .wr_addr_i(write_stage_entry_q),
      .wr_data_i(write_stage_row_q)
  );

  assign line_read_row = line_bypass_q ? line_bypass_row_q : line_ram_row;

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
  logic                     sub_idle         [MRAM_SUBARRAYS];
  logic                     sub_head_queued  [MRAM_SUBARRAYS];
  logic                     sub_start_grant  [MRAM_SUBARRAYS];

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
    assign sub_head_queued[s] = !sub_queue_empty[s] && wq_state_q[head] == ENTRY_QUEUED;
    assign sub_head_valid[s] = sub_head_queued[s] && sub_start_grant[s];
    assign sub_restart[s] = wq_restart_q[sub_active_entry[s]];
    assign sub_active_merge[s] = wr_in_valid_q && wr_hit[sub_active_entry[s]];
    assign sub_queue_pop[s] = sub_finish[s] && (sub_finish_kind[s] == FINISH_RETIRE ||
        (sub_finish_kind[s] == FINISH_FREE && !sub_active_merge[s]));

    bt_mramc_subarray #(
        .ROWS   (ROWS),
        .ENTRY_W(ENTRY_W),
        .SLOT_W (SLOT_W)
    ) u_subarray (
        .clk            (clk),
        .rst_n          (rst_n),
        .instance_id    (6'(bank_id) * 6'd8 + 6'(s)),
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
        .head_data_i    (line_read_row),
        .head_full_i    (wq_full_q[head]),
        .restart_i      (sub_restart[s]),
        .retry_limit_i  (mram_if.retry_limit),
        .idle_o         (sub_idle[s]),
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
        wq_set_q[e] <= wr_in_set_q;
        wq_way_q[e] <= wr_in_way_q;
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

  // READ PATH
  logic              read_hit;
  logic [ SUB_W-1:0] rd_in_sub;
  logic [ ROW_W-1:0] rd_in_row;
  logic              rd_forward;
  logic              new_slot_found;
  logic [SLOT_W-1:0] rsp_slot;
  logic              slot_valid_q                                                       [SLOTS];
  logic              dec_in_valid;
  logic              dec_in_ready;
  logic [SLOT_W-1:0] dec_in_tag;
  logic              dec_out_valid;
  logic [       1:0] dec_out_status;
  logic [       1:0] dec_out_errors;  // checked against the status by the bound checker

  assign read_hit  = rd_hit != '0;
  assign rd_in_sub = rd_in_set_q[SUB_W-1:0];
  assign rd_in_row = row_of(rd_in_set_q, rd_in_way_q);

  bt_mramc_read #(
      .TAG_W  (TAG_W),
      .ROW_W  (ROW_W),
      .SUB_W  (SUB_W),
      .SLOTS  (SLOTS),
      .SLOT_W (SLOT_W),
      .SPACE_W(SPACE_W)
  ) u_read (
      .clk                (clk),
      .rst_n              (rst_n),
      .rd_in_valid_i      (rd_in_valid_q),
      .rd_in_tag_i        (rd_in_tag_q),
      .rd_in_sub_i        (rd_in_sub),
      .rd_in_row_i        (rd_in_row),
      .rd_in_hit_i        (read_hit),
      .forward_line_i     (forward_row[LINE_W-1:0]),
      .sub_busy_i         (sub_busy),
      .sub_urgent_i       (sub_urgent),
      .sub_read_issue_o   (sub_read_issue),
      .sub_read_row_o     (sub_read_row),
      .sub_read_slot_o    (sub_read_slot),
      .sub_reads_waiting_o(sub_reads_waiting),
      .sub_return_valid_i (sub_return_valid),
      .sub_return_slot_i  (sub_return_slot),
      .sub_return_data_i  (sub_return_data),
      .rsp_valid_o        (mram_if.rsp_valid),
      .rsp_tag_o          (mram_if.rsp_tag),
      .rsp_data_o         (mram_if.rsp_data),
      .rsp_status_o       (mram_if.rsp_status),
      .rsp_syndrome_o     (mram_if.rsp_syndrome),
      .forward_o          (rd_forward),
      .new_slot_found_o   (new_slot_found),
      .rsp_slot_o         (rsp_slot),
      .slot_valid_o       (slot_valid_q),
      .dec_in_valid_o     (dec_in_valid),
      .dec_in_ready_o     (dec_in_ready),
      .dec_in_tag_o       (dec_in_tag),
      .dec_out_valid_o    (dec_out_valid),
      .dec_out_status_o   (dec_out_status),
      .dec_out_errors_o   (dec_out_errors)
  );


  // RETIREMENT
  logic [ENTRIES-1:0] retire_waiting;
  logic               retire_any;
  logic [ENTRY_W-1:0] retire_pick;
  logic               retire_request;
  logic               retire_load;
  logic               retire_load_q;
  logic [ LINE_W-1:0] retire_line;
  logic [ LINE_W-1:0] retire_line_q;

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

  assign retire_request = !retire_valid_q && retire_any;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_valid_q <= 1'b0;
      retire_load_q  <= 1'b0;
      retire_entry_q <= '0;
    end else begin
      retire_load_q <= retire_load;
      if (retire_fire) begin
        retire_valid_q <= 1'b0;
      end else if (retire_load) begin
        retire_valid_q <= 1'b1;
        retire_entry_q <= retire_pick;
      end
    end
  end

  // The line is read from the RAM as the request is raised and kept in a copy after that. A
  // write still in the accept stage is passed through, so the line handed over at the
  // handshake includes every write accepted before it.
  assign retire_line = !retire_load_q ? retire_line_q :
      write_stage_valid_q && write_stage_entry_q == retire_entry_q ?
      write_stage_row_q[LINE_W-1:0] : line_read_row[LINE_W-1:0];

  always_ff @(posedge clk) begin
    if (retire_valid_q) retire_line_q <= mram_if.retire_data;
  end

  assign mram_if.retire_valid = retire_valid_q;
  assign mram_if.retire_set = wq_set_q[retire_entry_q];
  assign mram_if.retire_way = wq_way_q[retire_entry_q];
  assign mram_if.retire_data = wr_in_valid_q && wr_hit[retire_entry_q] ? wr_in_data_q :
      retire_line;

  // LINE READ TURN
  // The four engine starts and the retirement request take the queue copy in round-robin
  // order, so a waiting reader gets the port within four cycles.
  logic [ READERS-1:0] reader_request;
  logic [ READERS-1:0] reader_turn;
  logic [READER_W-1:0] reader_turn_q;  // requester with the highest priority
  logic [READER_W-1:0] reader_turn_next;

  assign line_forward = rd_in_valid_q && read_hit;

  always_comb begin
    for (int s = 0; s < MRAM_SUBARRAYS; s++) reader_request[s] = sub_idle[s] && sub_head_queued[s];
    reader_request[MRAM_SUBARRAYS] = retire_request;
  end

  always_comb begin
    for (int s = 0; s < MRAM_SUBARRAYS; s++) begin
      reader_bypass[s] = write_stage_valid_q && write_stage_entry_q == sub_head_entry[s];
    end
    reader_bypass[MRAM_SUBARRAYS] = write_stage_valid_q && write_stage_entry_q == retire_pick;
  end

  // A request is granted unless another one lies between the turn and it.
  always_comb begin
    for (int r = 0; r < READERS; r++) reader_turn[r] = reader_turn_q == READER_W'(r);
    for (int r = 0; r < READERS; r++) begin
      logic passed;
      passed = 1'b0;
      reader_grant[r] = reader_request[r];
      for (int d = 1; d < READERS; d++) begin
        passed = passed || reader_turn[(r - d + 1 + READERS) % READERS];
        if (reader_request[(r - d + READERS) % READERS] && !passed) reader_grant[r] = 1'b0;
      end
    end
  end

  assign line_read = reader_grant != '0;

  always_comb begin
    reader_turn_next = reader_turn_q;
    for (int r = 0; r < READERS; r++) begin
      if (reader_grant[r]) reader_turn_next = READER_W'((r + 1) % READERS);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reader_turn_q <= '0;
    end else begin
      reader_turn_q <= reader_turn_next;
    end
  end

  // Requester 0 also names the address when nothing is granted.
  always_comb begin
    line_read_entry = reader_grant[READERS-1:1] == '0 ? sub_head_entry[0] : '0;
    for (int s = 1; s < MRAM_SUBARRAYS; s++) begin
      if (reader_grant[s]) line_read_entry |= sub_head_entry[s];
    end
    if (reader_grant[MRAM_SUBARRAYS]) line_read_entry |= retire_pick;
  end

  assign retire_load = reader_grant[MRAM_SUBARRAYS];

  for (genvar s = 0; s < MRAM_SUBARRAYS; s++) begin : g_start_grant
    assign sub_start_grant[s] = reader_grant[s];
  end

  // EVENTS
  assign evt_forward_o = rd_forward;
  assign evt_corrected_o = dec_out_valid && dec_out_status == ECC_CORRECTED;
  assign evt_uncorrectable_o = dec_out_valid && dec_out_status == ECC_UNCORRECTABLE;

  for (genvar s = 0; s < MRAM_SUBARRAYS; s++) begin : g_read_event
    assign evt_read_o[s] = sub_read_issue[s] || sub_compare_issue[s];
  end

endmodule
