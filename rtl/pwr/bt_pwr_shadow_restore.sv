// Wake and restore side of the tag-shadow engine: shadow reads, record checks and tag writes.
module bt_pwr_shadow_restore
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
    localparam int GROUP_W = WORDS * LINE_W,
    localparam int ROW_W = $clog2(ROWS),
    localparam int WORD_INDEX_W = WORDS > 1 ? $clog2(WORDS) : 1
) (
    input logic clk,
    input logic rst_n,

    // SEQUENCER
    input  logic             wake_read,        // validity-record read state
    input  logic             restoring,
    input  logic [SEQ_W-1:0] seq,
    input  logic             clear_failed,     // the closing validity record was not written
    output logic             wake_reads_done,  // both validity records read
    output logic             wake_got,         // both validity records decoded
    output logic             wake_found,       // a validity record is readable
    output logic             wake_newest,      // sub-array of the newer readable record
    output logic [SEQ_W-1:0] wake_generation,
    output logic [SEQ_W-1:0] wake_seq,
    output logic             wake_valid,       // the newer record seals a checkpoint
    output logic             restore_done,     // every set checked and its tag row written
    output logic             restored,         // at least one set restored since reset
    output logic             restore_error,    // one-cycle pulse per set not restored

    // SHADOW READS
    output logic [MRAM_SUBARRAYS-1:0] read_valid,
    input  logic [MRAM_SUBARRAYS-1:0] read_ready,
    output logic [         ROW_W-1:0] read_row,

    // DECODED WORDS
    input logic                    decoded_word,
    input logic                    decoded_buffer,
    input logic [WORD_INDEX_W-1:0] decoded_k,
    input logic                    decoded_validity,
    input logic                    decoded_record,        // validity record of sub-array 1
    input logic [      LINE_W-1:0] decoded_data,
    input logic                    decoded_uncorrectable,

    // GROUP BUFFERS
    input logic [GROUP_W-1:0] group[2],

    // TAG ROWS
    output logic                            tag_wr_valid,
    input  logic                            tag_wr_ready,
    output logic [    SET_W-1:0]            tag_wr_set,
    output logic [MRAM_WAYS-1:0][TAG_W-1:0] tag_wr_tag,
    output logic [MRAM_WAYS-1:0]            tag_wr_line_valid,
    output logic [MRAM_WAYS-1:0]            tag_wr_dirty,
    output logic [MRAM_WAYS-1:0]            tag_wr_poison,
    output logic [MRAM_WAYS-1:0]            tag_wr_retired
);

  // RECORD GEOMETRY
  localparam int EntryW = TAG_W + 4;
  localparam int SeqLsb = MRAM_WAYS * EntryW;
  localparam int CrcLsb = RECORD_W - CRC_W;
  localparam int Groups = SETS / RECORDS;
  localparam int TotalWords = Groups * WORDS;
  localparam int DataRows = TotalWords / MRAM_SUBARRAYS;
  localparam int ValidityRow = DataRows;
  localparam int WordW = $clog2(TotalWords);
  localparam int KW = WORD_INDEX_W;
  localparam int JW = RECORDS > 1 ? $clog2(RECORDS) : 1;
  localparam int CountW = $clog2(SETS + 1);

  // WORDS OF A RECORD
  function automatic logic [WORDS-1:0] record_words(input int j);
    logic [WORDS-1:0] mask;
    mask = '0;
    for (int k = 0; k < WORDS; k++) begin
      if ((k * LINE_W) / RECORD_W <= j && j <= (k * LINE_W + LINE_W - 1) / RECORD_W) begin
        mask[k] = 1'b1;
      end
    end
    return mask;
  endfunction

  function automatic logic [RECORDS-1:0][WORDS-1:0] words_of_records();
    logic [RECORDS-1:0][WORDS-1:0] table_value;
    for (int j = 0; j < RECORDS; j++) table_value[j] = record_words(j);
    return table_value;
  endfunction

  localparam logic [RECORDS-1:0][WORDS-1:0] RecordWords = words_of_records();

  // SHADOW READS
  logic phase_q;  // shadow reads issue on even cycles only
  logic [WordW-1:0] read_word_q;  // next word to read
  logic [KW-1:0] read_k_q;
  logic read_buffer_q;
  logic read_done_q;
  logic [1:0] claimed_q;  // buffer holds or awaits a group not yet unpacked
  logic read_validity;
  logic read_data;
  logic [1:0] read_sub;
  logic [1:0] validity_reads_q;

  assign read_sub = wake_read ? {1'b0, validity_reads_q[0]} : read_word_q[1:0];
  assign read_validity = wake_read && !phase_q && !validity_reads_q[1] && read_ready[read_sub];
  assign read_data = restoring && !phase_q && !read_done_q &&
                     (read_k_q != '0 || !claimed_q[read_buffer_q]) && read_ready[read_sub];
  assign read_row = read_validity ? ROW_W'(ValidityRow) : ROW_W'(read_word_q >> 2);
  assign wake_reads_done = validity_reads_q[1];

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
        if (read_k_q == KW'(WORDS - 1)) begin
          read_k_q      <= '0;
          read_buffer_q <= !read_buffer_q;
        end else begin
          read_k_q <= read_k_q + 1'b1;
        end
      end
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
    end else if (decoded_validity) begin
      validity_got_q[decoded_record] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (decoded_validity) begin
      validity_read_q[decoded_record] <= decoded_data[VALIDITY_BODY_W+CRC_W-1:0];
      validity_clean_q[decoded_record] <= !decoded_uncorrectable &&
                                          decoded_data[LINE_W-1:VALIDITY_BODY_W+CRC_W] == '0;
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

  assign wake_got = &validity_got_q;
  assign wake_found = |readable;
  assign wake_newest = newer_one;
  assign wake_generation = read_generation[newer_one];
  assign wake_seq = read_seq[newer_one];
  assign wake_valid = read_valid_flag[newer_one];

  // GROUP BUFFERS
  logic record_valid_q;
  logic [RECORD_W-1:0] record_q;
  logic [SET_W-1:0] record_set_q;
  logic record_bad_q;
  logic record_advance;
  logic record_good;
  logic [CRC_W-1:0] record_crc;
  logic [CountW-1:0] records_done_q;
  logic [1:0][WORDS-1:0] present_q;
  logic [1:0][WORDS-1:0] bad_q;  // word uncorrectable
  logic unpack_buffer_q;
  logic [JW-1:0] unpack_j_q;
  logic [SET_W-1:0] unpack_set_q;
  logic unpack;
  logic unpack_last;

  assign unpack = restoring && &present_q[unpack_buffer_q] && (!record_valid_q || record_advance);
  assign unpack_last = unpack_j_q == JW'(RECORDS - 1);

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
      bad_q[decoded_buffer][decoded_k] <= decoded_uncorrectable;
    end
  end

  // RECORD CHECK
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
      record_q     <= group[unpack_buffer_q][unpack_j_q*RECORD_W+:RECORD_W];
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

  assign record_good = !record_bad_q && record_q[SeqLsb+:SEQ_W] == seq &&
                       record_q[CrcLsb+:CRC_W] == record_crc;

  // TAG WRITES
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
  assign restore_done = records_done_q == CountW'(SETS) && !write_head_valid;

endmodule
