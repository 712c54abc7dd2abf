// Checkpoint side of the tag-shadow engine: tag reads, record packing, words and failed words.
module bt_pwr_shadow_checkpoint
  import bt_pkg::*;
  import bt_pwr_pkg::*;
#(
    parameter int SETS = 1024,
    parameter int SET_W = 10,
    parameter int TAG_W = 22,
    parameter int ROWS = 193,
    localparam int RECORD_W = record_width(TAG_W),
    localparam int RECORDS = records_per_group(TAG_W),
    localparam int WORDS = words_per_group(TAG_W),
    localparam int ROW_W = $clog2(ROWS),
    localparam int RECORD_INDEX_W = RECORDS > 1 ? $clog2(RECORDS) : 1,
    localparam int WORD_INDEX_W = WORDS > 1 ? $clog2(WORDS) : 1
) (
    input logic clk,
    input logic rst_n,

    // SEQUENCER
    input  logic             active,     // checkpoint state
    input  logic             clear,      // ready state, counters return to the first group
    input  logic             drain,
    input  logic             abort,
    input  logic [SEQ_W-1:0] seq,
    output logic             last_emit,  // last word of the last group loads
    output logic             tags_idle,  // no tag read queued, outstanding or registered
    output logic             fail_empty,

    // TAG ROWS
    output logic                            tag_rd_valid,
    input  logic                            tag_rd_ready,
    output logic [    SET_W-1:0]            tag_rd_set,
    input  logic                            tag_rsp_valid,
    input  logic [MRAM_WAYS-1:0][TAG_W-1:0] tag_rsp_tag,
    input  logic [MRAM_WAYS-1:0]            tag_rsp_line_valid,
    input  logic [MRAM_WAYS-1:0]            tag_rsp_dirty,
    input  logic [MRAM_WAYS-1:0]            tag_rsp_poison,
    input  logic [MRAM_WAYS-1:0]            tag_rsp_retired,

    // GROUP BUFFER
    output logic                      record_write,
    output logic [RECORD_INDEX_W-1:0] record_slot,
    output logic [      RECORD_W-1:0] record,
    output logic [  WORD_INDEX_W-1:0] emit_k,        // word of the group buffer to load

    // SLOT LOADS
    input  logic [MRAM_SUBARRAYS-1:0] load_ready,
    output logic                      emit,
    output logic [               1:0] emit_sub,
    output logic [         ROW_W-1:0] emit_row,
    output logic [         SET_W-1:0] emit_set_first,
    output logic [         SET_W-1:0] emit_set_last,

    // SLOT RESULTS
    input  logic [MRAM_SUBARRAYS-1:0]            done_valid,
    output logic [MRAM_SUBARRAYS-1:0]            done_ready,
    input  logic [MRAM_SUBARRAYS-1:0]            done_fail,
    input  logic [MRAM_SUBARRAYS-1:0]            done_validity,
    input  logic [MRAM_SUBARRAYS-1:0][SET_W-1:0] done_set_first,
    input  logic [MRAM_SUBARRAYS-1:0][SET_W-1:0] done_set_last,

    // CLEAN JOBS FOR FAILED WORDS
    output logic             clean_valid,
    input  logic             clean_ready,
    output logic [SET_W-1:0] clean_set_first,
    output logic [SET_W-1:0] clean_set_last
);

  // RECORD GEOMETRY
  localparam int EntryW = TAG_W + 4;
  localparam int SeqLsb = MRAM_WAYS * EntryW;
  localparam int CrcLsb = RECORD_W - CRC_W;
  localparam int Groups = SETS / RECORDS;
  localparam int TotalWords = Groups * WORDS;
  localparam int WordW = $clog2(TotalWords);
  localparam int KW = WORD_INDEX_W;
  localparam int JW = RECORD_INDEX_W;
  localparam int CountW = $clog2(SETS + 1);

  // RECORDS OF A WORD
  function automatic logic [WORDS-1:0][JW-1:0] first_records();
    logic [WORDS-1:0][JW-1:0] table_value;
    for (int k = 0; k < WORDS; k++) table_value[k] = JW'((k * LINE_W) / RECORD_W);
    return table_value;
  endfunction

  function automatic logic [WORDS-1:0][JW-1:0] last_records();
    logic [WORDS-1:0][JW-1:0] table_value;
    for (int k = 0; k < WORDS; k++) table_value[k] = JW'((k * LINE_W + LINE_W - 1) / RECORD_W);
    return table_value;
  endfunction

  localparam logic [WORDS-1:0][JW-1:0] FirstRecord = first_records();
  localparam logic [WORDS-1:0][JW-1:0] LastRecord = last_records();

  // TAG READS AND RECORDS
  logic [SET_W:0] group_base_q;  // first set of the group being read
  logic [JW:0] read_count_q;
  logic [JW:0] record_count_q;
  logic [CountW-1:0] tag_outstanding_q;  // issued and not yet answered, queued ones included
  logic emitting_q;
  logic last_group;
  logic issue_tag_read;
  logic read_full;
  logic read_head_valid;
  logic rsp_seen_q;

  logic response_q;
  logic [JW-1:0] response_slot_q;
  logic [SET_W-1:0] response_set_q;
  logic [SeqLsb-1:0] response_entries_q;
  logic [CrcLsb-1:0] packed_record;
  logic [31:0] packed_crc;

  assign last_group = group_base_q == (SET_W + 1)'(SETS - RECORDS);
  assign issue_tag_read = active && !abort && !emitting_q &&
                          read_count_q != (JW + 1)'(RECORDS) && !read_full;

  // Tag reads leave through a two-entry queue and are counted when they are queued, so the
  // bank's tag_rd_ready and tag_rsp_valid reach only the queue pointers and a registered
  // decrement. The count can stay one high for a cycle, which only delays the drain.
  bt_flop_fifo #(
      .T    (logic [SET_W-1:0]),
      .DEPTH(2)
  ) u_tag_reads (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (issue_tag_read),
      .push_data (group_base_q[SET_W-1:0] + SET_W'(read_count_q)),
      .full      (read_full),
      .pop       (read_head_valid && tag_rd_ready),
      .head_valid(read_head_valid),
      .head      (tag_rd_set)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_seen_q <= 1'b0;
      tag_outstanding_q <= '0;
    end else begin
      rsp_seen_q <= tag_rsp_valid;
      tag_outstanding_q <= tag_outstanding_q + CountW'(issue_tag_read) - CountW'(rsp_seen_q);
    end
  end

  assign tag_rd_valid = read_head_valid;
  assign tags_idle = tag_outstanding_q == '0 && !response_q;

  // responses are registered, then packed with their CRC into the group buffer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_q <= 1'b0;
    end else begin
      response_q <= tag_rsp_valid && active;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_rsp_valid) begin
      response_slot_q <= record_count_q[JW-1:0];
      response_set_q  <= group_base_q[SET_W-1:0] + SET_W'(record_count_q);
      for (int i = 0; i < MRAM_WAYS; i++) begin
        response_entries_q[i*EntryW+:EntryW] <= {
          tag_rsp_retired[i],
          tag_rsp_poison[i],
          tag_rsp_dirty[i],
          tag_rsp_line_valid[i],
          tag_rsp_tag[i]
        };
      end
    end
  end

  always_comb begin
    packed_record = '0;
    packed_record[SeqLsb-1:0] = response_entries_q;
    packed_record[SeqLsb+:SEQ_W] = seq;
  end

  bt_pwr_crc32 #(
      .DATA_W(CrcLsb + 16)
  ) u_pack_crc (
      .data_i({16'(response_set_q), packed_record}),
      .crc_o (packed_crc)
  );

  assign record_write = response_q;
  assign record_slot  = response_slot_q;
  assign record       = {packed_crc, packed_record};

  // WORDS
  logic [WordW-1:0] word_q;  // next word to write
  logic [KW-1:0] emit_k_q;

  assign emit_sub = word_q[1:0];
  assign emit = active && emitting_q && !abort && load_ready[emit_sub];
  assign last_emit = emit && last_group && emit_k_q == KW'(WORDS - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_count_q   <= '0;
      record_count_q <= '0;
      emitting_q     <= 1'b0;
      group_base_q   <= '0;
      word_q         <= '0;
      emit_k_q       <= '0;
    end else if (clear) begin
      read_count_q   <= '0;
      record_count_q <= '0;
      emitting_q     <= 1'b0;
      group_base_q   <= '0;
      word_q         <= '0;
      emit_k_q       <= '0;
    end else begin
      if (issue_tag_read) read_count_q <= read_count_q + 1'b1;
      if (tag_rsp_valid && active) record_count_q <= record_count_q + 1'b1;
      if (response_q && response_slot_q == JW'(RECORDS - 1)) emitting_q <= 1'b1;
      if (emit) begin
        word_q <= word_q + 1'b1;
        if (emit_k_q == KW'(WORDS - 1)) begin
          emit_k_q       <= '0;
          emitting_q     <= 1'b0;
          read_count_q   <= '0;
          record_count_q <= '0;
          group_base_q   <= group_base_q + (SET_W + 1)'(RECORDS);
        end else begin
          emit_k_q <= emit_k_q + 1'b1;
        end
      end
    end
  end

  assign emit_k         = emit_k_q;
  assign emit_row       = ROW_W'(word_q >> 2);
  assign emit_set_first = group_base_q[SET_W-1:0] + SET_W'(FirstRecord[emit_k_q]);
  assign emit_set_last  = group_base_q[SET_W-1:0] + SET_W'(LastRecord[emit_k_q]);

  // FAILED WORDS
  localparam int FailDepth = 4;
  logic [FailDepth-1:0][SET_W-1:0] fail_first_q;
  logic [FailDepth-1:0][SET_W-1:0] fail_last_q;
  logic [1:0] fail_head_q;
  logic [1:0] fail_tail_q;
  logic [2:0] fail_count_q;
  logic fail_push;
  logic [1:0] fail_sub;
  logic fail_pop;

  always_comb begin
    fail_push  = 1'b0;
    fail_sub   = '0;
    done_ready = '0;
    for (int s = MRAM_SUBARRAYS - 1; s >= 0; s--) begin
      if (done_valid[s] && !done_validity[s] && done_fail[s] && !drain) begin
        fail_push = 1'b1;
        fail_sub  = 2'(s);
      end
    end
    for (int s = 0; s < MRAM_SUBARRAYS; s++) begin
      done_ready[s] = done_validity[s] || !done_fail[s] || drain;
    end
    if (fail_push && fail_count_q != 3'(FailDepth)) begin
      done_ready[fail_sub] = 1'b1;
    end else begin
      fail_push = 1'b0;
    end
  end

  assign clean_valid = fail_count_q != '0 && !drain;
  assign clean_set_first = fail_first_q[fail_head_q];
  assign clean_set_last = fail_last_q[fail_head_q];
  assign fail_pop = (clean_valid && clean_ready) || (drain && fail_count_q != '0);
  assign fail_empty = fail_count_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fail_head_q  <= '0;
      fail_tail_q  <= '0;
      fail_count_q <= '0;
    end else begin
      if (fail_push) fail_tail_q <= fail_tail_q + 1'b1;
      if (fail_pop) fail_head_q <= fail_head_q + 1'b1;
      fail_count_q <= fail_count_q + 3'(fail_push) - 3'(fail_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (fail_push) begin
      fail_first_q[fail_tail_q] <= done_set_first[fail_sub];
      fail_last_q[fail_tail_q]  <= done_set_last[fail_sub];
    end
  end

endmodule
