// Data side of one bank: MRAM read routing, the refetch entry, MSHRs with evictions, and the egress streams.
module bt_bank_data
  import bt_pkg::*;
  import bt_bank_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
          bt_mem_if.bank mem_if,

    // P4 pass and its decision
    // The pass arrives whole, and only its line, core, source and data are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input pass_t                             p4_pass,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                              p4_commit,
    input egress_alloc_t [    NUM_CORES-1:0] egress_first,
    input egress_alloc_t [    NUM_CORES-1:0] egress_second,
    input logic                              refetch_ok,
    input logic          [EGRESS_SLOT_W-1:0] reply_slot,
    input evict_alloc_t                      evict_alloc,
    input mshr_cmd_t                         mshr_cmd,

    // P5 SRAM line of the P4 pass
    input logic [LINE_W-1:0] sram_line,
    input logic              sram_uncorrectable,
    input logic              sram_corrected,

    // MRAM controller
    input logic                         mram_rsp_valid,
    input logic        [MRAM_TAG_W-1:0] mram_rsp_tag,
    input logic        [    LINE_W-1:0] mram_rsp_data,
    input ecc_status_e                  mram_rsp_status,
    input logic        [    LINE_W-1:0] retire_data,

    // core messages
    output logic      [NUM_CORES-1:0] msg_valid,
    output core_msg_t [NUM_CORES-1:0] msg,
    input  logic      [NUM_CORES-1:0] msg_ready,

    // refetch entry
    output logic                   refetch_drop,
    output logic [LINE_ADDR_W-1:0] refetch_line,
    input  logic                   refetch_take,
    output logic                   refetch_read,
    output logic                   refetch_busy,

    // tables
    output mshr_t [        MSHRS-1:0]                    mshr,
    output logic  [        MSHRS-1:0][       LINE_W-1:0] mshr_buffer,
    output logic  [EVICT_ENTRIES-1:0]                    evict_valid,
    output logic  [EVICT_ENTRIES-1:0][  LINE_ADDR_W-1:0] evict_line,
    output logic  [EVICT_ENTRIES-1:0][  WRITE_SEQ_W-1:0] evict_seq,
    output logic  [  AWR_ENTRIES-1:0]                    await_valid,
    output logic  [  AWR_ENTRIES-1:0][  LINE_ADDR_W-1:0] await_line,
    output logic  [  AWR_ENTRIES-1:0][  WRITE_SEQ_W-1:0] await_seq,
    output logic  [        EVICT_W:0]                    evict_free_count,
    output logic  [      EVICT_W-1:0]                    evict_next_index,
    output logic  [  WRITE_SEQ_W-1:0]                    next_write_seq,
    output logic  [  WRITE_SEQ_W-1:0]                    write_done_count,
    output logic  [        MSHRS-1:0]                    mshr_freed,
    output logic                                         evict_freed,
    output logic                                         demand_read,
    output logic  [    NUM_CORES-1:0][  EGRESS_SLOT_W:0] egress_free,
    output logic  [    NUM_CORES-1:0][EGRESS_SLOT_W-1:0] egress_next_slot
);

  // MRAM READ DATA
  logic mram_to_evict;
  logic mram_to_mshr;
  logic mram_to_egress;
  logic [NUM_CORES-1:0] mram_core_select;
  logic mram_poison;

  assign mram_to_evict = mram_rsp_valid && mram_rsp_tag[MRAM_TAG_EVICT]
      && !mram_rsp_tag[MRAM_TAG_MSHR] && !mram_rsp_tag[MRAM_TAG_MIGRATE];
  assign mram_to_mshr = mram_rsp_valid && mram_rsp_tag[MRAM_TAG_EVICT]
      && mram_rsp_tag[MRAM_TAG_MSHR];
  assign mram_to_egress = mram_rsp_valid && !mram_rsp_tag[MRAM_TAG_EVICT];
  assign mram_core_select = NUM_CORES'(1) << mram_rsp_tag[EGRESS_SLOT_W+:CORE_W];
  assign mram_poison = mram_rsp_status == ECC_UNCORRECTABLE;

  // REFETCH ENTRY
  logic [NUM_CORES-1:0] sram_hold;
  logic mram_hold;
  logic refetch_issued;
  logic late_valid;
  logic [NUM_CORES-1:0] late_core_select;
  logic [EGRESS_SLOT_W-1:0] late_slot;
  logic [LINE_W-1:0] late_data;
  logic late_poison;
  logic p4_reply_data;
  logic p5_reply;
  data_source_e p5_source;
  logic [CORE_W-1:0] p5_core;
  logic [EGRESS_SLOT_W-1:0] p5_slot;
  logic [LINE_ADDR_W-1:0] p5_line;

  assign p4_reply_data = p4_pass.valid && p4_commit && egress_first[p4_pass.core].valid
      && !egress_first[p4_pass.core].msg.is_snoop
      && egress_first[p4_pass.core].msg.rsp_op == RSP_DATA;

  // The reply is checked in P5, where its SRAM line is decoded.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p5_reply  <= 1'b0;
      p5_source <= DATA_NONE;
    end else begin
      p5_reply  <= p4_reply_data && refetch_ok;
      p5_source <= p4_reply_data ? egress_first[p4_pass.core].source : DATA_NONE;
    end
  end

  always_ff @(posedge clk) begin
    p5_core <= p4_pass.core;
    p5_slot <= reply_slot;
    p5_line <= p4_pass.line;
  end

  bt_bank_refetch u_refetch (
      .clk               (clk),
      .rst_n             (rst_n),
      .p5_reply          (p5_reply),
      .p5_source         (p5_source),
      .p5_core           (p5_core),
      .p5_slot           (p5_slot),
      .p5_line           (p5_line),
      .sram_uncorrectable(sram_uncorrectable),
      .sram_hold         (sram_hold),
      .mram_valid        (mram_to_egress),
      .mram_core         (mram_rsp_tag[EGRESS_SLOT_W+:CORE_W]),
      .mram_slot         (mram_rsp_tag[EGRESS_SLOT_W-1:0]),
      .mram_uncorrectable(mram_poison),
      .mram_hold         (mram_hold),
      .drop_valid        (refetch_drop),
      .line              (refetch_line),
      .drop_take         (refetch_take),
      .read_valid        (refetch_read),
      .read_issued       (refetch_issued),
      .fill_valid        (mem_if.fill_valid),
      .fill_entry        (mem_if.fill_entry),
      .fill_data         (mem_if.fill_data),
      .fill_error        (mem_if.fill_error),
      .late_valid        (late_valid),
      .late_core_select  (late_core_select),
      .late_slot         (late_slot),
      .late_data         (late_data),
      .late_poison       (late_poison),
      .busy              (refetch_busy)
  );

  // MSHRS AND EVICTIONS
  // A retired line leaves with the queue entry's data as the controller hands it over. An SRAM
  // line and its poison reach the entry in P5.
  logic [LINE_W-1:0] evict_data;

  assign evict_data = p4_pass.source == SOURCE_RETIRE ? retire_data : p4_pass.data;

  bt_mshr u_mshr (
      .clk             (clk),
      .rst_n           (rst_n),
      .cmd             (mshr_cmd),
      .cmd_data        (p4_pass.data),
      .evict_alloc     (evict_alloc),
      .evict_data      (evict_data),
      .sram_data       (sram_line),
      .sram_poison     (sram_uncorrectable),
      .sram_corrected  (sram_corrected),
      .mram_valid      (mram_to_evict),
      .mram_index      (mram_rsp_tag[EVICT_W-1:0]),
      .mram_mshr_valid (mram_to_mshr),
      .mram_mshr_index (mram_rsp_tag[MSHR_W-1:0]),
      .mram_data       (mram_rsp_data),
      .mram_poison     (mram_poison),
      .mram_corrected  (mram_rsp_status == ECC_CORRECTED),
      .refetch_read    (refetch_read),
      .refetch_line    (refetch_line),
      .refetch_issued  (refetch_issued),
      .mem_if          (mem_if),
      .entry           (mshr),
      .buffer          (mshr_buffer),
      .evict_valid     (evict_valid),
      .evict_line      (evict_line),
      .evict_seq       (evict_seq),
      .await_valid     (await_valid),
      .await_line      (await_line),
      .await_seq       (await_seq),
      .evict_free_count(evict_free_count),
      .evict_next_index(evict_next_index),
      .next_write_seq  (next_write_seq),
      .write_done_count(write_done_count),
      .mshr_freed      (mshr_freed),
      .evict_freed     (evict_freed),
      .demand_read     (demand_read)
  );

  // EGRESS
  bt_bank_egress u_egress (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_first     (egress_first),
      .alloc_second    (egress_second),
      .sram_data       (sram_line),
      .sram_poison     (sram_uncorrectable),
      .sram_hold       (sram_hold),
      .mram_valid      (mram_to_egress),
      .mram_core_select(mram_core_select),
      .mram_slot       (mram_rsp_tag[EGRESS_SLOT_W-1:0]),
      .mram_data       (mram_rsp_data),
      .mram_poison     (mram_poison),
      .mram_hold       (mram_hold),
      .late_valid      (late_valid),
      .late_core_select(late_core_select),
      .late_slot       (late_slot),
      .late_data       (late_data),
      .late_poison     (late_poison),
      .msg_valid       (msg_valid),
      .msg             (msg),
      .msg_ready       (msg_ready),
      .free_count      (egress_free),
      .next_slot       (egress_next_slot)
  );

endmodule
