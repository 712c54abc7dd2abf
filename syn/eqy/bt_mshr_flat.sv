// Flat-port view of bt_mshr for the equivalence proofs, with reset in the first cycle.
module bt_mshr_flat
  import bt_pkg::*;
  import bt_bank_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  mshr_cmd_t                                         cmd,
    input  logic         [       LINE_W-1:0]                  cmd_data,
    input  evict_alloc_t                                      evict_alloc,
    input  logic         [       LINE_W-1:0]                  evict_data,
    input  logic         [       LINE_W-1:0]                  sram_data,
    input  logic                                              sram_poison,
    input  logic                                              sram_corrected,
    input  logic                                              mram_valid,
    input  logic         [      EVICT_W-1:0]                  mram_index,
    input  logic                                              mram_mshr_valid,
    input  logic         [       MSHR_W-1:0]                  mram_mshr_index,
    input  logic         [       LINE_W-1:0]                  mram_data,
    input  logic                                              mram_poison,
    input  logic                                              mram_corrected,
    input  logic                                              refetch_read,
    input  logic         [  LINE_ADDR_W-1:0]                  refetch_line,
    output logic                                              refetch_issued,
    output logic                                              rd_valid,
    input  logic                                              rd_ready,
    output logic         [  LINE_ADDR_W-1:0]                  rd_line,
    output logic         [   RD_ENTRY_W-1:0]                  rd_entry,
    input  logic                                              fill_valid,
    input  logic         [   RD_ENTRY_W-1:0]                  fill_entry,
    input  logic         [       LINE_W-1:0]                  fill_data,
    input  logic                                              fill_error,
    output logic                                              wr_valid,
    input  logic                                              wr_ready,
    output logic         [  LINE_ADDR_W-1:0]                  wr_line,
    output logic         [       LINE_W-1:0]                  wr_data,
    output logic                                              wr_poison,
    input  logic                                              wr_done,
    input  logic                                              wr_error,
    output mshr_t        [        MSHRS-1:0]                  entry,
    output logic         [        MSHRS-1:0][     LINE_W-1:0] buffer,
    output logic         [EVICT_ENTRIES-1:0]                  evict_valid,
    output logic         [EVICT_ENTRIES-1:0][LINE_ADDR_W-1:0] evict_line,
    output logic         [EVICT_ENTRIES-1:0][WRITE_SEQ_W-1:0] evict_seq,
    output logic         [  AWR_ENTRIES-1:0]                  await_valid,
    output logic         [  AWR_ENTRIES-1:0][LINE_ADDR_W-1:0] await_line,
    output logic         [  AWR_ENTRIES-1:0][WRITE_SEQ_W-1:0] await_seq,
    output logic         [        EVICT_W:0]                  evict_free_count,
    output logic         [      EVICT_W-1:0]                  evict_next_index,
    output logic         [  WRITE_SEQ_W-1:0]                  next_write_seq,
    output logic         [  WRITE_SEQ_W-1:0]                  write_done_count,
    output logic         [        MSHRS-1:0]                  mshr_freed,
    output logic                                              evict_freed
);

  // RESET FIRST
  // The flop starts at zero, so bt_mshr is reset in the first cycle whatever rst_n does. The
  // state before that reset is arbitrary and differs between gold and gate, so the outputs are
  // held at zero in that one cycle.
  logic reset_seen = 1'b0;
  logic unit_rst_n;

  always_ff @(posedge clk) reset_seen <= 1'b1;

  assign unit_rst_n = rst_n && reset_seen;

  // UNIT
  bt_mem_if mem_if ();

  logic                                       unit_refetch_issued;
  mshr_t [        MSHRS-1:0]                  unit_entry;
  logic  [        MSHRS-1:0][     LINE_W-1:0] unit_buffer;
  logic  [EVICT_ENTRIES-1:0]                  unit_evict_valid;
  logic  [EVICT_ENTRIES-1:0][LINE_ADDR_W-1:0] unit_evict_line;
  logic  [EVICT_ENTRIES-1:0][WRITE_SEQ_W-1:0] unit_evict_seq;
  logic  [  AWR_ENTRIES-1:0]                  unit_await_valid;
  logic  [  AWR_ENTRIES-1:0][LINE_ADDR_W-1:0] unit_await_line;
  logic  [  AWR_ENTRIES-1:0][WRITE_SEQ_W-1:0] unit_await_seq;
  logic  [        EVICT_W:0]                  unit_evict_free_count;
  logic  [      EVICT_W-1:0]                  unit_evict_next_index;
  logic  [  WRITE_SEQ_W-1:0]                  unit_next_write_seq;
  logic  [  WRITE_SEQ_W-1:0]                  unit_write_done_count;
  logic  [        MSHRS-1:0]                  unit_mshr_freed;
  logic                                       unit_evict_freed;

  bt_mshr u_mshr (
      .clk             (clk),
      .rst_n           (unit_rst_n),
      .cmd             (cmd),
      .cmd_data        (cmd_data),
      .evict_alloc     (evict_alloc),
      .evict_data      (evict_data),
      .sram_data       (sram_data),
      .sram_poison     (sram_poison),
      .sram_corrected  (sram_corrected),
      .mram_valid      (mram_valid),
      .mram_index      (mram_index),
      .mram_mshr_valid (mram_mshr_valid),
      .mram_mshr_index (mram_mshr_index),
      .mram_data       (mram_data),
      .mram_poison     (mram_poison),
      .mram_corrected  (mram_corrected),
      .refetch_read    (refetch_read),
      .refetch_line    (refetch_line),
      .refetch_issued  (unit_refetch_issued),
      .mem_if          (mem_if),
      .entry           (unit_entry),
      .buffer          (unit_buffer),
      .evict_valid     (unit_evict_valid),
      .evict_line      (unit_evict_line),
      .evict_seq       (unit_evict_seq),
      .await_valid     (unit_await_valid),
      .await_line      (unit_await_line),
      .await_seq       (unit_await_seq),
      .evict_free_count(unit_evict_free_count),
      .evict_next_index(unit_evict_next_index),
      .next_write_seq  (unit_next_write_seq),
      .write_done_count(unit_write_done_count),
      .mshr_freed      (unit_mshr_freed),
      .evict_freed     (unit_evict_freed)
  );

  // FLAT PORTS
  assign mem_if.rd_ready = rd_ready;
  assign mem_if.fill_valid = fill_valid;
  assign mem_if.fill_entry = fill_entry;
  assign mem_if.fill_data = fill_data;
  assign mem_if.fill_error = fill_error;
  assign mem_if.wr_ready = wr_ready;
  assign mem_if.wr_done = wr_done;
  assign mem_if.wr_error = wr_error;

  assign rd_valid = reset_seen && mem_if.rd_valid;
  assign rd_line = reset_seen ? mem_if.rd_line : '0;
  assign rd_entry = reset_seen ? mem_if.rd_entry : '0;
  assign wr_valid = reset_seen && mem_if.wr_valid;
  assign wr_line = reset_seen ? mem_if.wr_line : '0;
  assign wr_data = reset_seen ? mem_if.wr_data : '0;
  assign wr_poison = reset_seen && mem_if.wr_poison;

  assign refetch_issued = reset_seen && unit_refetch_issued;
  assign entry = reset_seen ? unit_entry : '0;
  assign buffer = reset_seen ? unit_buffer : '0;
  assign evict_valid = reset_seen ? unit_evict_valid : '0;
  assign evict_line = reset_seen ? unit_evict_line : '0;
  assign evict_seq = reset_seen ? unit_evict_seq : '0;
  assign await_valid = reset_seen ? unit_await_valid : '0;
  assign await_line = reset_seen ? unit_await_line : '0;
  assign await_seq = reset_seen ? unit_await_seq : '0;
  assign evict_free_count = reset_seen ? unit_evict_free_count : '0;
  assign evict_next_index = reset_seen ? unit_evict_next_index : '0;
  assign next_write_seq = reset_seen ? unit_next_write_seq : '0;
  assign write_done_count = reset_seen ? unit_write_done_count : '0;
  assign mshr_freed = reset_seen ? unit_mshr_freed : '0;
  assign evict_freed = reset_seen && unit_evict_freed;

endmodule
