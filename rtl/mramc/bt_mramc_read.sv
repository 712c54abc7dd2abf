// Read slots, array read issue, line decoder and response port of the MRAM controller.
module bt_mramc_read
  import bt_pkg::*;
#(
    parameter int TAG_W   = 6,
    parameter int ROW_W   = 12,
    parameter int SUB_W   = 2,
    parameter int SLOTS   = 16,
    parameter int SLOT_W  = 4,
    parameter int SPACE_W = 5
) (
    input logic clk,
    input logic rst_n,

    // accepted read
    input logic                  rd_in_valid_i,
    input logic [     TAG_W-1:0] rd_in_tag_i,
    input logic [     SUB_W-1:0] rd_in_sub_i,
    input logic [     ROW_W-1:0] rd_in_row_i,
    input logic                  rd_in_hit_i,      // row held in the write queue
    input logic [    LINE_W-1:0] forward_line_i,   // that entry, one cycle later

    // sub-arrays
    input  logic                  sub_busy_i         [MRAM_SUBARRAYS],
    input  logic                  sub_urgent_i       [MRAM_SUBARRAYS],
    output logic                  sub_read_issue_o   [MRAM_SUBARRAYS],
    output logic [     ROW_W-1:0] sub_read_row_o     [MRAM_SUBARRAYS],
    output logic [    SLOT_W-1:0] sub_read_slot_o    [MRAM_SUBARRAYS],
    output logic                  sub_reads_waiting_o[MRAM_SUBARRAYS],
    input  logic                  sub_return_valid_i [MRAM_SUBARRAYS],
    input  logic [    SLOT_W-1:0] sub_return_slot_i  [MRAM_SUBARRAYS],
    input  logic [MRAM_ROW_W-1:0] sub_return_data_i  [MRAM_SUBARRAYS],

    // response port
    output logic                     rsp_valid_o,
    output logic        [ TAG_W-1:0] rsp_tag_o,
    output logic        [LINE_W-1:0] rsp_data_o,
    output ecc_status_e              rsp_status_o,
    output logic        [      15:0] rsp_syndrome_o,
    output logic                     forward_o,

    // slot and decoder state for the bound checker and the events
    output logic              new_slot_found_o,
    output logic [SLOT_W-1:0] rsp_slot_o,
    output logic              slot_valid_o    [SLOTS],
    output logic              dec_in_valid_o,
    output logic              dec_in_ready_o,
    output logic [SLOT_W-1:0] dec_in_tag_o,
    output logic              dec_out_valid_o,
    output logic [       1:0] dec_out_status_o,
    output logic [       1:0] dec_out_errors_o
);

  // READ SLOTS
  logic                  slot_valid_q   [SLOTS];
  logic [     TAG_W-1:0] slot_tag_q     [SLOTS];
  logic [     ROW_W-1:0] slot_row_q     [SLOTS];
  logic                  slot_stored_q  [SLOTS];  // raw row waiting for the decoder
  logic                  slot_forward_q [SLOTS];  // queue data waiting for the response port

  logic [    SLOT_W-1:0] new_slot;
  logic                  new_slot_found;
  logic                  rd_forward;
  logic                  rd_to_array;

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

  // A read that finds its row queued reads the entry now, so later merges stay hidden. A read
  // that misses reaches the array first, as a sub-array starts no write while a read waits.
  assign rd_forward  = rd_in_valid_i && rd_in_hit_i;
  assign rd_to_array = rd_in_valid_i && !rd_in_hit_i;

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
    assign read_open[s] = !sub_busy_i[s] && (!sub_urgent_i[s] || ahead_q[s] != '0);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_count_q[s] <= '0;
        ahead_q[s]      <= '0;
      end else begin
        read_count_q[s] <= read_count_q[s] + SPACE_W'(read_queue_push[s]) -
            SPACE_W'(read_queue_pop[s]);
        if (!sub_urgent_i[s]) begin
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
    direct_issue = rd_to_array && !queued_issue && read_queue_empty[rd_in_sub_i] &&
        !sub_busy_i[rd_in_sub_i] && !sub_urgent_i[rd_in_sub_i];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_pointer_q <= '0;
    end else if (queued_issue) begin
      issue_pointer_q <= queued_sub + 1'b1;
    end
  end

  for (genvar s = 0; s < MRAM_SUBARRAYS; s++) begin : g_read_queue
    assign read_queue_pop[s] = queued_issue && queued_sub == SUB_W'(unsigned'(s));
    assign read_queue_push[s] = rd_to_array && !direct_issue && rd_in_sub_i == SUB_W'(unsigned'(s));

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

    assign sub_read_issue_o[s] = read_queue_pop[s] ||
        (direct_issue && rd_in_sub_i == SUB_W'(unsigned'(s)));
    assign sub_read_slot_o[s] = read_queue_pop[s] ? read_queue_head[s] : new_slot;
    assign sub_read_row_o[s] = read_queue_pop[s] ? slot_row_q[read_queue_head[s]] : rd_in_row_i;
    assign sub_reads_waiting_o[s] = sub_urgent_i[s] ? ahead_q[s] != '0 :
        !read_queue_empty[s] || (rd_to_array && rd_in_sub_i == SUB_W'(unsigned'(s)));
  end

  // PARKED ROWS
  // An array return that cannot enter the decoder is parked in the row RAM under its slot. A
  // parked row is read one cycle before it goes to the decoder, and it goes ahead of a live
  // return in that cycle. A live return enters straight when no parked row is on the RAM port,
  // which gives the 15-cycle unloaded read.
  logic                  live_valid;
  logic [    SLOT_W-1:0] live_slot;
  logic [MRAM_ROW_W-1:0] live_data;
  logic                  live_parked;
  logic                  park_fetch;
  logic [    SLOT_W-1:0] park_fetch_slot;
  logic                  park_fetch_valid_q;
  logic [    SLOT_W-1:0] park_fetch_slot_q;
  logic [MRAM_ROW_W-1:0] parked_row;
  logic                  dec_in_valid;
  logic                  dec_in_ready;
  logic [    SLOT_W-1:0] dec_in_tag;
  logic [MRAM_ROW_W-1:0] dec_in_row;
  logic                  dec_out_valid;
  logic [    SLOT_W-1:0] dec_out_tag;
  logic [    LINE_W-1:0] dec_out_data;
  logic [           1:0] dec_out_status;
  logic [           1:0] dec_out_errors;  // checked against the status by the bound checker
  logic [          15:0] dec_out_syndrome;

  always_comb begin
    live_valid = 1'b0;
    live_slot  = '0;
    live_data  = sub_return_data_i[0];
    for (int s = MRAM_SUBARRAYS - 1; s >= 0; s--) begin
      if (sub_return_valid_i[s]) begin
        live_valid = 1'b1;
        live_slot  = sub_return_slot_i[s];
        live_data  = sub_return_data_i[s];
      end
    end
  end

  // The row on the RAM port this cycle is not fetched again once the decoder takes it.
  always_comb begin
    park_fetch = 1'b0;
    park_fetch_slot = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (slot_stored_q[i] && !(park_fetch_valid_q && dec_in_ready &&
                                park_fetch_slot_q == SLOT_W'(unsigned'(i)))) begin
        park_fetch = 1'b1;
        park_fetch_slot = SLOT_W'(unsigned'(i));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      park_fetch_valid_q <= 1'b0;
    end else begin
      park_fetch_valid_q <= park_fetch;
    end
  end

  always_ff @(posedge clk) begin
    if (park_fetch) park_fetch_slot_q <= park_fetch_slot;
  end

  assign live_parked = live_valid && (park_fetch_valid_q || !dec_in_ready);

  bt_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(MRAM_ROW_W)
  ) u_parked_rows (
      .clk      (clk),
      .rd_en_i  (park_fetch),
      .rd_addr_i(park_fetch_slot),
      .rd_data_o(parked_row),
      .wr_en_i  (live_parked),
      .wr_addr_i(live_slot),
      .wr_data_i(live_data)
  );

  // DECODE
  assign dec_in_valid = park_fetch_valid_q || live_valid;
  assign dec_in_tag   = park_fetch_valid_q ? park_fetch_slot_q : live_slot;
  assign dec_in_row   = park_fetch_valid_q ? parked_row : live_data;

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

  // FORWARDED LINES
  // The queued line arrives one cycle after the accept and goes out at once unless the decoder
  // holds the response port. Otherwise it waits in the line RAM under its slot. A waiting line
  // is read only in a cycle with no decoder input, no correction in its last stage and no new
  // forward, so the response port is free when the line leaves the RAM.
  logic              forward_new_q;
  logic [SLOT_W-1:0] forward_new_slot_q;
  logic              forward_park;
  logic              line_fetch;
  logic [SLOT_W-1:0] line_fetch_slot;
  logic              line_fetch_valid_q;
  logic [SLOT_W-1:0] line_fetch_slot_q;
  logic [LINE_W-1:0] waiting_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward_new_q <= 1'b0;
    end else begin
      forward_new_q <= rd_forward;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_forward) forward_new_slot_q <= new_slot;
  end

  assign forward_park = forward_new_q && dec_out_valid;

  always_comb begin
    line_fetch = 1'b0;
    line_fetch_slot = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (slot_forward_q[i] && !(line_fetch_valid_q &&
                                 line_fetch_slot_q == SLOT_W'(unsigned'(i)))) begin
        line_fetch = 1'b1;
        line_fetch_slot = SLOT_W'(unsigned'(i));
      end
    end
    line_fetch = line_fetch && !dec_in_valid && dec_in_ready && !rd_forward;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_fetch_valid_q <= 1'b0;
    end else begin
      line_fetch_valid_q <= line_fetch;
    end
  end

  always_ff @(posedge clk) begin
    if (line_fetch) line_fetch_slot_q <= line_fetch_slot;
  end

  bt_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(LINE_W)
  ) u_waiting_lines (
      .clk      (clk),
      .rd_en_i  (line_fetch),
      .rd_addr_i(line_fetch_slot),
      .rd_data_o(waiting_line),
      .wr_en_i  (forward_park),
      .wr_addr_i(forward_new_slot_q),
      .wr_data_i(forward_line_i)
  );

  // RESPONSE
  logic              rsp_valid;
  logic [SLOT_W-1:0] rsp_slot;

  always_comb begin
    rsp_valid  = dec_out_valid || line_fetch_valid_q || forward_new_q;
    rsp_slot   = forward_new_slot_q;
    rsp_data_o = forward_line_i;
    if (dec_out_valid) begin
      rsp_slot   = dec_out_tag;
      rsp_data_o = dec_out_data;
    end else if (line_fetch_valid_q) begin
      rsp_slot   = line_fetch_slot_q;
      rsp_data_o = waiting_line;
    end
  end

  assign rsp_valid_o = rsp_valid;
  assign rsp_tag_o = slot_tag_q[rsp_slot];
  assign rsp_status_o = dec_out_valid ? ecc_status_e'(dec_out_status) : ECC_CLEAN;
  assign rsp_syndrome_o = dec_out_valid ? dec_out_syndrome : '0;
  assign forward_o = rd_forward;

  // SLOT UPDATE
  always_ff @(posedge clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      if (!rst_n) begin
        slot_valid_q[i]   <= 1'b0;
        slot_stored_q[i]  <= 1'b0;
        slot_forward_q[i] <= 1'b0;
      end else begin
        if (rd_in_valid_i && new_slot == SLOT_W'(unsigned'(i))) begin
          slot_valid_q[i] <= 1'b1;
        end else if (rsp_valid && rsp_slot == SLOT_W'(unsigned'(i))) begin
          slot_valid_q[i] <= 1'b0;
        end
        if (forward_park && forward_new_slot_q == SLOT_W'(unsigned'(i))) begin
          slot_forward_q[i] <= 1'b1;
        end else if (line_fetch_valid_q && line_fetch_slot_q == SLOT_W'(unsigned'(i))) begin
          slot_forward_q[i] <= 1'b0;
        end
        if (live_parked && live_slot == SLOT_W'(unsigned'(i))) begin
          slot_stored_q[i] <= 1'b1;
        end else if (park_fetch_valid_q && dec_in_ready &&
                     park_fetch_slot_q == SLOT_W'(unsigned'(i))) begin
          slot_stored_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      if (rd_in_valid_i && new_slot == SLOT_W'(unsigned'(i))) begin
        slot_tag_q[i] <= rd_in_tag_i;
        slot_row_q[i] <= rd_in_row_i;
      end
    end
  end

  // CHECKER VIEW
  assign new_slot_found_o = new_slot_found;
  assign rsp_slot_o       = rsp_slot;
  assign slot_valid_o     = slot_valid_q;
  assign dec_in_valid_o   = dec_in_valid;
  assign dec_in_ready_o   = dec_in_ready;
  assign dec_in_tag_o     = dec_in_tag;
  assign dec_out_valid_o  = dec_out_valid;
  assign dec_out_status_o = dec_out_status;
  assign dec_out_errors_o = dec_out_errors;

endmodule
