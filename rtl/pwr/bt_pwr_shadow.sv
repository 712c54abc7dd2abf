// Tag-shadow engine of one bank: checkpoint, validity records and restore.
module bt_pwr_shadow
  import bt_pkg::*;
#(
    parameter int SETS  = 1024,
    parameter int SET_W = 10,
    parameter int TAG_W = 22
) (
    input logic              clk,
    input logic              rst_n,
    input logic [BANK_W-1:0] bank_id,  // constant, tied off in bt_pwr
    input logic [       2:0] retry_limit,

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
  localparam int KW = Words > 1 ? $clog2(Words) : 1;
  localparam int JW = Records > 1 ? $clog2(Records) : 1;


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
        .ROWS (Rows),
        .SET_W(SET_W)
    ) u_slot (
        .clk           (clk),
        .rst_n         (rst_n),
        .instance_id   (6'(SHADOW_INSTANCE_BASE) + 6'(bank_id) * 6'(MRAM_SUBARRAYS) + 6'(s)),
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

  // CHECKPOINT
  logic [GroupW-1:0] group_q[2];  // checkpoint uses buffer 0, restore both
  logic record_write;
  logic [JW-1:0] record_slot;
  logic [RecordW-1:0] record;
  logic [KW-1:0] emit_k;
  logic emit;
  logic [1:0] emit_sub;
  logic [RowW-1:0] emit_row;
  logic [SET_W-1:0] emit_set_first;
  logic [SET_W-1:0] emit_set_last;
  logic last_emit;
  logic tags_idle;
  logic fail_empty;

  bt_pwr_shadow_checkpoint #(
      .SETS (SETS),
      .SET_W(SET_W),
      .TAG_W(TAG_W),
      .ROWS (Rows)
  ) u_checkpoint (
      .clk               (clk),
      .rst_n             (rst_n),
      .active            (state_q == SH_CHECKPOINT),
      .clear             (state_q == SH_READY),
      .drain             (state_q == SH_DRAIN),
      .abort             (abort),
      .seq               (seq_q),
      .last_emit         (last_emit),
      .tags_idle         (tags_idle),
      .fail_empty        (fail_empty),
      .tag_rd_valid      (tag_rd_valid),
      .tag_rd_ready      (tag_rd_ready),
      .tag_rd_set        (tag_rd_set),
      .tag_rsp_valid     (tag_rsp_valid),
      .tag_rsp_tag       (tag_rsp_tag),
      .tag_rsp_line_valid(tag_rsp_line_valid),
      .tag_rsp_dirty     (tag_rsp_dirty),
      .tag_rsp_poison    (tag_rsp_poison),
      .tag_rsp_retired   (tag_rsp_retired),
      .record_write      (record_write),
      .record_slot       (record_slot),
      .record            (record),
      .emit_k            (emit_k),
      .load_ready        (load_ready),
      .emit              (emit),
      .emit_sub          (emit_sub),
      .emit_row          (emit_row),
      .emit_set_first    (emit_set_first),
      .emit_set_last     (emit_set_last),
      .done_valid        (done_valid),
      .done_ready        (done_ready),
      .done_fail         (done_fail),
      .done_validity     (done_validity),
      .done_set_first    (done_set_first),
      .done_set_last     (done_set_last),
      .clean_valid       (clean_valid),
      .clean_ready       (clean_ready),
      .clean_set_first   (clean_set_first),
      .clean_set_last    (clean_set_last)
  );

  // SLOT LOADS
  // Validity records and words share the encoder, and never load in the same cycle.
  logic [MRAM_CHECK_W-1:0] check;
  logic [LINE_W-1:0] encode_word;
  logic load_validity_now;

  assign load_validity_now = state_q == SH_VALIDITY && !validity_issued_q &&
                             load_ready[{1'b0, validity_target}];
  assign encode_word = load_validity_now ? validity_word : group_q[0][emit_k*LINE_W+:LINE_W];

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
  assign load_row       = load_validity_now ? RowW'(ValidityRow) : emit_row;
  assign load_validity  = load_validity_now;
  assign load_set_first = emit_set_first;
  assign load_set_last  = emit_set_last;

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

  // WAKE AND RESTORE
  logic clear_failed;
  logic wake_reads_done;
  logic wake_got;
  logic wake_found;
  logic wake_newest;
  logic [SEQ_W-1:0] wake_generation;
  logic [SEQ_W-1:0] wake_seq;
  logic wake_valid;
  logic restore_done;

  bt_pwr_shadow_restore #(
      .SETS (SETS),
      .SET_W(SET_W),
      .TAG_W(TAG_W),
      .ROWS (Rows)
  ) u_restore (
      .clk                  (clk),
      .rst_n                (rst_n),
      .wake_read            (state_q == SH_WAKE_READ),
      .restoring            (state_q == SH_RESTORE),
      .seq                  (seq_q),
      .clear_failed         (clear_failed),
      .wake_reads_done      (wake_reads_done),
      .wake_got             (wake_got),
      .wake_found           (wake_found),
      .wake_newest          (wake_newest),
      .wake_generation      (wake_generation),
      .wake_seq             (wake_seq),
      .wake_valid           (wake_valid),
      .restore_done         (restore_done),
      .restored             (restored),
      .restore_error        (restore_error),
      .read_valid           (read_valid),
      .read_ready           (read_ready),
      .read_row             (read_row),
      .decoded_word         (decoded_word),
      .decoded_buffer       (decoded_buffer),
      .decoded_k            (decoded_k),
      .decoded_validity     (out_valid && out_tag[DecodeTagW-1]),
      .decoded_record       (out_tag[0]),
      .decoded_data         (out_data),
      .decoded_uncorrectable(ecc_status_e'(out_status) == ECC_UNCORRECTABLE),
      .group                (group_q),
      .tag_wr_valid         (tag_wr_valid),
      .tag_wr_ready         (tag_wr_ready),
      .tag_wr_set           (tag_wr_set),
      .tag_wr_tag           (tag_wr_tag),
      .tag_wr_line_valid    (tag_wr_line_valid),
      .tag_wr_dirty         (tag_wr_dirty),
      .tag_wr_poison        (tag_wr_poison),
      .tag_wr_retired       (tag_wr_retired)
  );

  // GROUP BUFFERS
  always_ff @(posedge clk) begin
    if (record_write) begin
      group_q[0][record_slot*RecordW+:RecordW] <= record;
    end else if (decoded_word) begin
      group_q[decoded_buffer][decoded_k*LINE_W+:LINE_W] <= decoded_data;
    end
  end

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
          if (wake_reads_done) state_q <= SH_WAKE_WAIT;
        end
        SH_WAKE_WAIT: begin
          if (wake_got) state_q <= SH_WAKE_DECIDE;
        end
        SH_WAKE_DECIDE: begin
          if (wake_found) begin
            newest_q     <= wake_newest;
            generation_q <= wake_generation;
            seq_q        <= wake_seq;
          end
          if (wake_found && wake_valid) begin
            state_q <= SH_RESTORE;
          end else begin
            state_q <= SH_READY;
            wake_q  <= 1'b0;
          end
        end
        SH_RESTORE: begin
          if (restore_done) begin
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
          end else if (last_emit) begin
            state_q <= SH_FINISH;
          end
        end
        SH_FINISH: begin
          if (abort) begin
            state_q <= SH_DRAIN;
          end else if (slots_free && fail_empty && !walk_busy && steps_idle) begin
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
          if (slots_free && tags_idle) begin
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
