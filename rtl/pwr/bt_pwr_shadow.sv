// Tag-shadow engine of one bank: checkpoint, validity records and restore.
module bt_pwr_shadow
  import bt_pkg::*;
#(
    parameter int BANK  = 0,
    parameter int SETS  = 1024,
    parameter int SET_W = 10,
    parameter int TAG_W = 22
) (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] retry_limit,

    // CLUSTER SEQUENCER
    input  logic checkpoint_start,
    input  logic abort,             // stop, and clear a validity record that may be valid
    output logic ready,             // no operation in progress
    output logic sealed,            // the checkpoint and its validity record verified
    output logic failed,            // a validity record could not be written
    output logic restore_busy,
    output logic restored,          // at least one set restored since reset
    output logic restore_error,     // one-cycle pulse per set not restored

    // CLEAN JOBS FOR FAILED WORDS
    output logic             clean_valid,
    input  logic             clean_ready,
    output logic [SET_W-1:0] clean_set_first,
    output logic [SET_W-1:0] clean_set_last,
    input  logic             walk_busy,
    input  logic             steps_idle,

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
    output logic                            tag_wr_valid,
    input  logic                            tag_wr_ready,
    output logic [    SET_W-1:0]            tag_wr_set,
    output logic [MRAM_WAYS-1:0][TAG_W-1:0] tag_wr_tag,
    output logic [MRAM_WAYS-1:0]            tag_wr_line_valid,
    output logic [MRAM_WAYS-1:0]            tag_wr_dirty,
    output logic [MRAM_WAYS-1:0]            tag_wr_poison,
    output logic [MRAM_WAYS-1:0]            tag_wr_retired
);

  import bt_pwr_pkg::*;

  // RECORD GEOMETRY
  localparam int EntryW = TAG_W + 4;
  localparam int SeqLsb = MRAM_WAYS * EntryW;
  localparam int RecordW = record_width(TAG_W);
  localparam int CrcLsb = RecordW - CRC_W;
  localparam int Records = records_per_group(TAG_W);  // records in a group
  localparam int Words = words_per_group(TAG_W);  // shadow words in a group
  localparam int GroupW = Words * LINE_W;
  localparam int Groups = SETS / Records;
  localparam int TotalWords = Groups * Words;
  localparam int DataRows = TotalWords / MRAM_SUBARRAYS;
  localparam int ValidityRow = DataRows;
  localparam int Rows = DataRows + 1;
  localparam int RowW = $clog2(Rows);
  localparam int WordW = $clog2(TotalWords);
  localparam int KW = Words > 1 ? $clog2(Words) : 1;
  localparam int JW = Records > 1 ? $clog2(Records) : 1;
  localparam int CountW = $clog2(SETS + 1);

  if (SeqLsb + SEQ_W > CrcLsb) begin : g_record_error
    $error("bt_pwr_shadow: record fields do not fit");
  end

  typedef enum logic [3:0] {
    SH_WAKE_READ,    // read both validity records
    SH_WAKE_WAIT,
    SH_WAKE_DECIDE,
    SH_RESTORE,
    SH_VALIDITY,     // write a validity record
    SH_READY,
    SH_CHECKPOINT,
    SH_FINISH,       // last words, clean jobs and their write-backs
    SH_SEALED,
    SH_FAILED,
    SH_DRAIN         // abort: let writes and tag reads end
  } shadow_state_e;

  typedef enum logic [1:0] {
    VALIDITY_BUMP,
    VALIDITY_FINAL,
    VALIDITY_CLEAR
  } validity_kind_e;

  shadow_state_e state_q;
  logic wake_q;
  logic phase_q;  // shadow reads issue on even cycles only
  logic touched_q;  // a valid record may be in the shadow
  logic [SEQ_W-1:0] seq_q;
  logic [SEQ_W-1:0] generation_q;
  logic newest_q;  // sub-array holding the newest record

  // SLOTS
  logic [MRAM_SUBARRAYS-1:0] load_valid;
  logic [MRAM_SUBARRAYS-1:0] load_ready;
  logic [MRAM_ROW_W-1:0] load_data;
  logic [RowW-1:0] load_row;
  logic load_validity;
  logic [SET_W-1:0] load_set_first;
  logic [SET_W-1:0] load_set_last;
  logic [MRAM_SUBARRAYS-1:0] done_valid;
  logic [MRAM_SUBARRAYS-1:0] done_ready;
  logic [MRAM_SUBARRAYS-1:0] done_fail;
  logic [MRAM_SUBARRAYS-1:0] done_validity;
  logic [MRAM_SUBARRAYS-1:0][SET_W-1:0] done_set_first;
  logic [MRAM_SUBARRAYS-1:0][SET_W-1:0] done_set_last;
  logic [MRAM_SUBARRAYS-1:0] read_valid;
  logic [MRAM_SUBARRAYS-1:0] read_ready;
  logic [RowW-1:0] read_row;
  logic [MRAM_SUBARRAYS-1:0] rd_valid;
  logic [MRAM_SUBARRAYS-1:0][MRAM_ROW_W-1:0] rd_data;
  logic slots_free;

  for (genvar s = 0; s < MRAM_SUBARRAYS; s++) begin : g_slot
    bt_pwr_slot #(
        .ROWS    (Rows),
        .INSTANCE(SHADOW_INSTANCE_BASE + BANK * MRAM_SUBARRAYS + s),
        .SET_W   (SET_W)
    ) u_slot (
        .clk           (clk),
        .rst_n         (rst_n),
        .retry_limit   (retry_limit),
        .stop          (state_q == SH_DRAIN),
        .load_valid    (load_valid[s]),
        .load_ready    (load_ready[s]),
        .load_data     (load_data),
        .load_row      (load_row),
        .load_validity (load_validity),
        .load_set_first(load_set_first),
        .load_set_last (load_set_last),
        .done_valid    (done_valid[s]),
        .done_ready    (done_ready[s]),
        .done_fail     (done_fail[s]),
        .done_validity (done_validity[s]),
        .done_set_first(done_set_first[s]),
        .done_set_last (done_set_last[s]),
        .read_valid    (read_valid[s]),
        .read_ready    (read_ready[s]),
        .read_row      (read_row),
        .rd_valid      (rd_valid[s]),
        .rd_data       (rd_data[s])
    );
  end

  assign slots_free = &load_ready;

  // RECORD LAYOUT
  function automatic int first_record(input int k);
    return (k * LINE_W) / RecordW;
  endfunction

  function automatic int last_record(input int k);
    return (k * LINE_W + LINE_W - 1) / RecordW;
  endfunction

  function automatic logic [Words-1:0][JW-1:0] first_records();
    logic [Words-1:0][JW-1:0] table_value;
    for (int k = 0; k < Words; k++) table_value[k] = JW'(first_record(k));
    return table_value;
  endfunction

  function automatic logic [Words-1:0][JW-1:0] last_records();
    logic [Words-1:0][JW-1:0] table_value;
    for (int k = 0; k < Words; k++) table_value[k] = JW'(last_record(k));
    return table_value;
  endfunction

  localparam logic [Words-1:0][JW-1:0] FirstRecord = first_records();
  localparam logic [Words-1:0][JW-1:0] LastRecord = last_records();

  function automatic logic [Words-1:0] record_words(input int j);
    logic [Words-1:0] mask;
    mask = '0;
    for (int k = 0; k < Words; k++) begin
      if (first_record(k) <= j && j <= last_record(k)) mask[k] = 1'b1;
    end
    return mask;
  endfunction

  // VALIDITY RECORDS
  validity_kind_e                       validity_kind_q;
  logic                                 validity_issued_q;
  logic                                 validity_retry_q;  // second attempt, in the other row
  logic                                 validity_target;
  logic           [          SEQ_W-1:0] validity_seq;
  logic           [VALIDITY_BODY_W-1:0] validity_body;
  logic           [         LINE_W-1:0] validity_word;
  logic           [          CRC_W-1:0] validity_crc;
  logic                                 validity_done;
  logic                                 validity_ok;

  assign validity_target = validity_retry_q ? newest_q : !newest_q;
  assign validity_seq = validity_kind_q == VALIDITY_BUMP ? seq_q + 1'b1 : seq_q;

  bt_pwr_crc32 #(
      .DATA_W(VALIDITY_BODY_W)
  ) u_validity_crc (
      .data_i(validity_body),
      .crc_o (validity_crc)
  );

  always_comb begin
    validity_body = '0;
    validity_body[31:0] = VALIDITY_MAGIC;
    validity_body[47:32] = generation_q + 1'b1;
    validity_body[63:48] = validity_seq;
    validity_body[64] = validity_kind_q == VALIDITY_FINAL;
    validity_body[80:65] = 16'(SETS);
  end

  assign validity_word = LINE_W'({validity_crc, validity_body});

  assign validity_done = |(done_valid & done_validity);
  assign validity_ok   = !(|(done_valid & done_validity & done_fail));

  // CHECKPOINT: TAG READS AND RECORDS
  logic [GroupW-1:0] group_q[2];  // checkpoint uses buffer 0, restore both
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

  assign last_group = group_base_q == (SET_W + 1)'(SETS - Records);
  assign issue_tag_read = state_q == SH_CHECKPOINT && !abort && !emitting_q &&
                          read_count_q != (JW + 1)'(Records) && !read_full;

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

  // responses are registered, then packed with their CRC into the group buffer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_q <= 1'b0;
    end else begin
      response_q <= tag_rsp_valid && state_q == SH_CHECKPOINT;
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
    packed_record[SeqLsb+:SEQ_W] = seq_q;
  end

  bt_pwr_crc32 #(
      .DATA_W(CrcLsb + 16)
  ) u_pack_crc (
      .data_i({16'(response_set_q), packed_record}),
      .crc_o (packed_crc)
  );

  // CHECKPOINT: WORDS
  logic [WordW-1:0] word_q;  // next word to write
  logic [KW-1:0] emit_k_q;
  logic [LINE_W-1:0] emit_word;
  logic [1:0] emit_sub;
  logic emit;
  logic [MRAM_CHECK_W-1:0] check;
  logic [LINE_W-1:0] encode_word;

  assign emit_word = group_q[0][emit_k_q*LINE_W+:LINE_W];
  assign emit_sub = word_q[1:0];
  assign emit = state_q == SH_CHECKPOINT && emitting_q && !abort && load_ready[emit_sub];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_count_q   <= '0;
      record_count_q <= '0;
      emitting_q     <= 1'b0;
      group_base_q   <= '0;
      word_q         <= '0;
      emit_k_q       <= '0;
    end else if (state_q == SH_READY) begin
      read_count_q   <= '0;
      record_count_q <= '0;
      emitting_q     <= 1'b0;
      group_base_q   <= '0;
      word_q         <= '0;
      emit_k_q       <= '0;
    end else begin
      if (issue_tag_read) read_count_q <= read_count_q + 1'b1;
      if (tag_rsp_valid && state_q == SH_CHECKPOINT) record_count_q <= record_count_q + 1'b1;
      if (response_q && response_slot_q == JW'(Records - 1)) emitting_q <= 1'b1;
      if (emit) begin
        word_q <= word_q + 1'b1;
        if (emit_k_q == KW'(Words - 1)) begin
          emit_k_q       <= '0;
          emitting_q     <= 1'b0;
          read_count_q   <= '0;
          record_count_q <= '0;
          group_base_q   <= group_base_q + (SET_W + 1)'(Records);
        end else begin
          emit_k_q <= emit_k_q + 1'b1;
        end
      end
    end
  end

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
      if (done_valid[s] && !done_validity[s] && done_fail[s] && state_q != SH_DRAIN) begin
        fail_push = 1'b1;
        fail_sub  = 2'(s);
      end
    end
    for (int s = 0; s < MRAM_SUBARRAYS; s++) begin
      done_ready[s] = done_validity[s] || !done_fail[s] || state_q == SH_DRAIN;
    end
    if (fail_push && fail_count_q != 3'(FailDepth)) begin
      done_ready[fail_sub] = 1'b1;
    end else begin
      fail_push = 1'b0;
    end
  end

  assign clean_valid = fail_count_q != '0 && state_q != SH_DRAIN;
  assign clean_set_first = fail_first_q[fail_head_q];
  assign clean_set_last = fail_last_q[fail_head_q];
  assign fail_pop = (clean_valid && clean_ready) || (state_q == SH_DRAIN && fail_count_q != '0);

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

  // SLOT LOADS
  // Validity records and words share the encoder, and never load in the same cycle.
  logic load_validity_now;

  assign load_validity_now = state_q == SH_VALIDITY && !validity_issued_q &&
                             load_ready[{1'b0, validity_target}];
  assign encode_word = load_validity_now ? validity_word : emit_word;

  bt_ecc_bch_enc u_encode (
      .data_i (encode_word),
      .check_o(check)
  );

  always_comb begin
    load_valid = '0;
    if (load_validity_now) load_valid[{1'b0, validity_target}] = 1'b1;
    if (emit) load_valid[emit_sub] = 1'b1;
  end

  assign load_data      = {check, encode_word};

  assign load_row       = load_validity_now ? RowW'(ValidityRow) : RowW'(word_q >> 2);
  assign load_validity  = load_validity_now;
  assign load_set_first = group_base_q[SET_W-1:0] + SET_W'(FirstRecord[emit_k_q]);
  assign load_set_last  = group_base_q[SET_W-1:0] + SET_W'(LastRecord[emit_k_q]);

  // SHADOW READS
  logic [WordW-1:0] read_word_q;  // next word to read
  logic [KW-1:0] read_k_q;
  logic read_buffer_q;
  logic read_done_q;
  logic [1:0] claimed_q;  // buffer holds or awaits a group not yet unpacked
  logic read_validity;
  logic read_data;
  logic [1:0] read_sub;
  logic [1:0] validity_reads_q;

  assign read_sub = state_q == SH_WAKE_READ ? {1'b0, validity_reads_q[0]} : read_word_q[1:0];
  assign read_validity = state_q == SH_WAKE_READ && !phase_q && !validity_reads_q[1] &&
                         read_ready[read_sub];
  assign read_data = state_q == SH_RESTORE && !phase_q && !read_done_q &&
                     (read_k_q != '0 || !claimed_q[read_buffer_q]) && read_ready[read_sub];
  assign read_row = read_validity ? RowW'(ValidityRow) : RowW'(read_word_q >> 2);

  always_comb begin
    read_valid = '0;
    if (read_validity || read_data) read_valid[read_sub] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q          <= 1'b0;
      validity_reads_q <= '0;
      read_word_q      <= '0;
      read_k_q         <= '0;
      read_buffer_q    <= 1'b0;
      read_done_q      <= 1'b0;
    end else begin
      phase_q <= !phase_q;
      if (read_validity) validity_reads_q <= {validity_reads_q[0], 1'b1};
      if (read_data) begin
        read_word_q <= read_word_q + 1'b1;
        if (read_word_q == WordW'(TotalWords - 1)) read_done_q <= 1'b1;
        if (read_k_q == KW'(Words - 1)) begin
          read_k_q      <= '0;
          read_buffer_q <= !read_buffer_q;
        end else begin
          read_k_q <= read_k_q + 1'b1;
        end
      end
    end
  end

  // DECODE
  // Reads come back in issue order, so the response counters give each word its place.
  localparam int DecodeTagW = 1 + 1 + KW;

  logic [KW-1:0] response_k_q;
  logic response_buffer_q;
  logic response_sub_q;  // validity record: sub-array 0 or 1
  logic in_valid;
  logic in_ready;
  logic [MRAM_ROW_W-1:0] in_row;
  logic [DecodeTagW-1:0] in_tag;
  logic out_valid;
  logic [DecodeTagW-1:0] out_tag;
  logic [LINE_W-1:0] out_data;
  logic [1:0] out_status;
  logic [1:0] decode_errors;  // checked against the status by the bound checker
  // Restore failures are not logged, so the syndrome has no reader.
  /* verilator lint_off UNUSEDSIGNAL */
  `pragma diagnostic push
  `pragma diagnostic ignore="-Wunused-but-set-variable"
  logic [15:0] decode_syndrome;
  `pragma diagnostic pop
  /* verilator lint_on UNUSEDSIGNAL */
  logic decoded_word;
  logic decoded_buffer;
  logic [KW-1:0] decoded_k;
  logic [LINE_W-1:0] decoded_data;

  assign in_valid = |rd_valid;

  always_comb begin
    in_row = '0;
    for (int s = 0; s < MRAM_SUBARRAYS; s++) begin
      if (rd_valid[s]) in_row = in_row | rd_data[s];
    end
  end

  assign in_tag = state_q == SH_WAKE_READ || state_q == SH_WAKE_WAIT ?
      {1'b1, 1'b0, KW'(response_sub_q)} : {1'b0, response_buffer_q, response_k_q};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_k_q      <= '0;
      response_buffer_q <= 1'b0;
      response_sub_q    <= 1'b0;
    end else if (in_valid) begin
      if (in_tag[DecodeTagW-1]) begin
        response_sub_q <= 1'b1;
      end else if (response_k_q == KW'(Words - 1)) begin
        response_k_q      <= '0;
        response_buffer_q <= !response_buffer_q;
      end else begin
        response_k_q <= response_k_q + 1'b1;
      end
    end
  end

  bt_ecc_bch_dec #(
      .TAG_W(DecodeTagW)
  ) u_decode (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid_i  (in_valid),
      .in_ready_o  (in_ready),
      .in_tag_i    (in_tag),
      .in_data_i   (in_row[LINE_W-1:0]),
      .in_check_i  (in_row[LINE_W+:MRAM_CHECK_W]),
      .out_valid_o (out_valid),
      .out_tag_o   (out_tag),
      .out_data_o  (out_data),
      .out_status_o(out_status),
      .out_errors_o(decode_errors),
      .out_syndrome_o(decode_syndrome)
  );

  assign decoded_word   = out_valid && !out_tag[DecodeTagW-1];
  assign decoded_buffer = out_tag[KW];
  assign decoded_k      = out_tag[KW-1:0];
  assign decoded_data   = out_data;

  // GROUP BUFFERS
  always_ff @(posedge clk) begin
    if (response_q) begin
      group_q[0][response_slot_q*RecordW+:RecordW] <= {packed_crc, packed_record};
    end else if (decoded_word) begin
      group_q[decoded_buffer][decoded_k*LINE_W+:LINE_W] <= decoded_data;
    end
  end

  // VALIDITY RECORDS AT WAKE
  logic [1:0] validity_got_q;
  logic [1:0][VALIDITY_BODY_W+CRC_W-1:0] validity_read_q;
  logic [1:0] validity_clean_q;  // decoded and the rest of the word zero
  logic [1:0][CRC_W-1:0] validity_read_crc;
  logic [1:0] readable;
  logic [1:0] read_valid_flag;
  logic [1:0][SEQ_W-1:0] read_generation;
  logic [1:0][SEQ_W-1:0] read_seq;
  logic newer_one;
  logic [SEQ_W-1:0] generation_gap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      validity_got_q <= '0;
    end else if (out_valid && out_tag[DecodeTagW-1]) begin
      validity_got_q[out_tag[0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid && out_tag[DecodeTagW-1]) begin
      validity_read_q[out_tag[0]] <= out_data[VALIDITY_BODY_W+CRC_W-1:0];
      validity_clean_q[out_tag[0]] <= ecc_status_e'(out_status) != ECC_UNCORRECTABLE &&
                                      out_data[LINE_W-1:VALIDITY_BODY_W+CRC_W] == '0;
    end
  end

  for (genvar r = 0; r < 2; r++) begin : g_validity_check
    bt_pwr_crc32 #(
        .DATA_W(VALIDITY_BODY_W)
    ) u_crc (
        .data_i(validity_read_q[r][VALIDITY_BODY_W-1:0]),
        .crc_o (validity_read_crc[r])
    );

    assign readable[r] = validity_clean_q[r] && validity_read_q[r][31:0] == VALIDITY_MAGIC &&
                         validity_read_q[r][80:65] == 16'(SETS) &&
                         validity_read_q[r][95:81] == '0 &&
                         validity_read_q[r][VALIDITY_BODY_W+:CRC_W] == validity_read_crc[r];
    assign read_generation[r] = validity_read_q[r][47:32];
    assign read_seq[r] = validity_read_q[r][63:48];
    assign read_valid_flag[r] = validity_read_q[r][64];
  end

  assign generation_gap = read_generation[1] - read_generation[0];
  assign newer_one = readable[1] && (!readable[0] || (!generation_gap[SEQ_W-1] &&
                                                       generation_gap != '0));

  // RESTORE: GROUP BUFFERS
  logic record_valid_q;
  logic [RecordW-1:0] record_q;
  logic [SET_W-1:0] record_set_q;
  logic record_bad_q;
  logic record_advance;
  logic record_good;
  logic [CRC_W-1:0] record_crc;
  logic [CountW-1:0] records_done_q;
  logic clear_failed;
  logic [1:0][Words-1:0] present_q;
  logic [1:0][Words-1:0] bad_q;  // word uncorrectable
  logic unpack_buffer_q;
  logic [JW-1:0] unpack_j_q;
  logic [SET_W-1:0] unpack_set_q;
  logic unpack;
  logic unpack_last;

  assign unpack = state_q == SH_RESTORE && &present_q[unpack_buffer_q] &&
                  (!record_valid_q || record_advance);
  assign unpack_last = unpack_j_q == JW'(Records - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      present_q       <= '0;
      claimed_q       <= '0;
      unpack_buffer_q <= 1'b0;
      unpack_j_q      <= '0;
      unpack_set_q    <= '0;
    end else begin
      if (read_data && read_k_q == '0) claimed_q[read_buffer_q] <= 1'b1;
      if (decoded_word) present_q[decoded_buffer][decoded_k] <= 1'b1;
      if (unpack) begin
        unpack_set_q <= unpack_set_q + 1'b1;
        if (unpack_last) begin
          unpack_j_q                 <= '0;
          unpack_buffer_q            <= !unpack_buffer_q;
          present_q[unpack_buffer_q] <= '0;
          claimed_q[unpack_buffer_q] <= 1'b0;
        end else begin
          unpack_j_q <= unpack_j_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (decoded_word) begin
      bad_q[decoded_buffer][decoded_k] <= ecc_status_e'(out_status) == ECC_UNCORRECTABLE;
    end
  end

  // RESTORE: RECORD CHECK AND TAG WRITES

  function automatic logic [Records-1:0][Words-1:0] words_of_records();
    logic [Records-1:0][Words-1:0] table_value;
    for (int j = 0; j < Records; j++) table_value[j] = record_words(j);
    return table_value;
  endfunction

  localparam logic [Records-1:0][Words-1:0] RecordWords = words_of_records();

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_valid_q <= 1'b0;
    end else if (unpack) begin
      record_valid_q <= 1'b1;
    end else if (record_advance) begin
      record_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (unpack) begin
      record_q     <= group_q[unpack_buffer_q][unpack_j_q*RecordW+:RecordW];
      record_set_q <= unpack_set_q;
      record_bad_q <= |(bad_q[unpack_buffer_q] & RecordWords[unpack_j_q]);
    end
  end

  bt_pwr_crc32 #(
      .DATA_W(CrcLsb + 16)
  ) u_check_crc (
      .data_i({16'(record_set_q), record_q[CrcLsb-1:0]}),
      .crc_o (record_crc)
  );

  assign record_good = !record_bad_q && record_q[SeqLsb+:SEQ_W] == seq_q &&
                       record_q[CrcLsb+:CRC_W] == record_crc;

  // Tag writes leave through a two-entry queue, so the bank's tag_wr_ready moves only the
  // queue pointers. Taken straight into the record stage it was too late for the unpack
  // enables at full size.
  typedef struct packed {
    logic [SET_W-1:0]  set;
    logic [SeqLsb-1:0] entries;
  } tag_write_t;

  logic       write_push;
  logic       write_full;
  logic       write_pop;
  logic       write_head_valid;
  tag_write_t write_head;

  assign record_advance = record_valid_q && !write_full;
  assign write_push = record_advance && record_good;
  assign write_pop = write_head_valid && tag_wr_ready;

  bt_flop_fifo #(
      .T    (tag_write_t),
      .DEPTH(2)
  ) u_tag_writes (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (write_push),
      .push_data ({record_set_q, record_q[SeqLsb-1:0]}),
      .full      (write_full),
      .pop       (write_pop),
      .head_valid(write_head_valid),
      .head      (write_head)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      records_done_q <= '0;
      restored       <= 1'b0;
      restore_error  <= 1'b0;
    end else begin
      restore_error <= (record_advance && !record_good) || clear_failed;
      if (record_advance) records_done_q <= records_done_q + 1'b1;
      if (write_pop) restored <= 1'b1;
    end
  end

  always_comb begin
    tag_wr_set = write_head.set;
    for (int i = 0; i < MRAM_WAYS; i++) begin
      {tag_wr_retired[i], tag_wr_poison[i], tag_wr_dirty[i], tag_wr_line_valid[i],
       tag_wr_tag[i]} = write_head.entries[i*EntryW+:EntryW];
    end
  end

  assign tag_wr_valid = write_head_valid;

  // SEQUENCE
  assign clear_failed = state_q == SH_VALIDITY && validity_kind_q == VALIDITY_CLEAR &&
                        validity_done && !validity_ok && validity_retry_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q           <= SH_WAKE_READ;
      wake_q            <= 1'b1;
      touched_q         <= 1'b0;
      seq_q             <= '0;
      generation_q      <= '0;
      newest_q          <= 1'b1;
      validity_kind_q   <= VALIDITY_CLEAR;
      validity_issued_q <= 1'b0;
      validity_retry_q  <= 1'b0;
    end else begin
      case (state_q)
        SH_WAKE_READ: begin
          if (validity_reads_q[1]) state_q <= SH_WAKE_WAIT;
        end
        SH_WAKE_WAIT: begin
          if (&validity_got_q) state_q <= SH_WAKE_DECIDE;
        end
        SH_WAKE_DECIDE: begin
          if (|readable) begin
            newest_q     <= newer_one;
            generation_q <= read_generation[newer_one];
            seq_q        <= read_seq[newer_one];
          end
          if (|readable && read_valid_flag[newer_one]) begin
            state_q <= SH_RESTORE;
          end else begin
            state_q <= SH_READY;
            wake_q  <= 1'b0;
          end
        end
        SH_RESTORE: begin
          if (records_done_q == CountW'(SETS) && !write_head_valid) begin
            state_q           <= SH_VALIDITY;
            validity_kind_q   <= VALIDITY_CLEAR;
            validity_issued_q <= 1'b0;
            validity_retry_q  <= 1'b0;
          end
        end
        SH_VALIDITY: begin
          if (load_validity_now) validity_issued_q <= 1'b1;
          if (load_validity_now && validity_kind_q == VALIDITY_FINAL) touched_q <= 1'b1;
          if (validity_done) begin
            if (validity_ok) begin
              generation_q <= generation_q + 1'b1;
              seq_q        <= validity_seq;
              newest_q     <= validity_target;
            end
            if (!validity_ok && !validity_retry_q) begin
              validity_retry_q  <= 1'b1;
              validity_issued_q <= 1'b0;
            end else begin
              if (validity_kind_q == VALIDITY_BUMP) begin
                state_q <= validity_ok ? SH_CHECKPOINT : SH_FAILED;
              end else if (validity_kind_q == VALIDITY_FINAL) begin
                state_q <= validity_ok ? SH_SEALED : SH_FAILED;
              end else begin
                state_q   <= SH_READY;
                wake_q    <= 1'b0;
                touched_q <= 1'b0;
              end
            end
          end
        end
        SH_READY: begin
          if (checkpoint_start) begin
            state_q           <= SH_VALIDITY;
            validity_kind_q   <= VALIDITY_BUMP;
            validity_issued_q <= 1'b0;
            validity_retry_q  <= 1'b0;
          end
        end
        SH_CHECKPOINT: begin
          if (abort) begin
            state_q <= SH_DRAIN;
          end else if (emit && last_group && emit_k_q == KW'(Words - 1)) begin
            state_q <= SH_FINISH;
          end
        end
        SH_FINISH: begin
          if (abort) begin
            state_q <= SH_DRAIN;
          end else if (slots_free && fail_count_q == '0 && !walk_busy && steps_idle) begin
            state_q           <= SH_VALIDITY;
            validity_kind_q   <= VALIDITY_FINAL;
            validity_issued_q <= 1'b0;
            validity_retry_q  <= 1'b0;
          end
        end
        SH_SEALED, SH_FAILED: begin
          if (abort) state_q <= SH_DRAIN;
        end
        SH_DRAIN: begin
          if (slots_free && tag_outstanding_q == '0 && !response_q) begin
            if (touched_q) begin
              state_q           <= SH_VALIDITY;
              validity_kind_q   <= VALIDITY_CLEAR;
              validity_issued_q <= 1'b0;
              validity_retry_q  <= 1'b0;
            end else begin
              state_q <= SH_READY;
            end
          end
        end
        default: state_q <= SH_READY;
      endcase
    end
  end


  assign ready        = state_q == SH_READY;
  assign sealed       = state_q == SH_SEALED;
  assign failed       = state_q == SH_FAILED;
  assign restore_busy = wake_q;


endmodule
