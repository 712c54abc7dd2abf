// Error reports of one bank towards the error log, one per cycle, and the scrub target of a corrected demand read.
module bt_bank_errors
  import bt_pkg::*;
  import bt_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // P4 errors of the row read by the pass: tag and way state, snoop filter, SRAM data
    input err_report_t row_error,
    input err_report_t sram_error,
    input logic        sram_demand, // the SRAM read was not a scrub read

    // MRAM reads, line and way recorded at issue by read tag
    input logic                          mram_issue,
    input logic        [ MRAM_TAG_W-1:0] mram_issue_tag,
    input logic        [LINE_ADDR_W-1:0] mram_issue_line,
    input logic        [      WAY_W-1:0] mram_issue_way,
    input logic                          mram_rsp_valid,
    input logic        [ MRAM_TAG_W-1:0] mram_rsp_tag,
    input ecc_status_e                   mram_rsp_status,
    input logic        [           15:0] mram_rsp_syndrome = '0,

    output err_report_t       report,
    output logic        [1:0] lost,    // reports dropped on a full queue in this cycle
    output logic              pending, // a report is queued or on the output

    // scrub of a line whose demand read was corrected
    output logic                   scrub_valid,
    output logic [LINE_ADDR_W-1:0] scrub_line,
    output logic [      WAY_W-1:0] scrub_way
);

  localparam int TAGS = 1 << MRAM_TAG_W;
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);

  // MRAM READS IN FLIGHT
  // Every outstanding read has its own tag, so the table needs no valid bits.
  logic [TAGS-1:0][LINE_ADDR_W-1:0] read_line;
  logic [TAGS-1:0][WAY_W-1:0] read_way;
  err_report_t mram_error;

  always_ff @(posedge clk) begin
    if (mram_issue) begin
      read_line[mram_issue_tag] <= mram_issue_line;
      read_way[mram_issue_tag]  <= mram_issue_way;
    end
  end

  always_comb begin
    mram_error = '0;
    mram_error.valid = mram_rsp_valid && mram_rsp_status != ECC_CLEAN;
    mram_error.kind = mram_rsp_status == ECC_CORRECTED ? ERR_CORRECTED : ERR_UNCORRECTABLE;
    mram_error.store = ERR_STORE_MRAM_DATA;
    mram_error.way = read_way[mram_rsp_tag];
    mram_error.line = read_line[mram_rsp_tag];
    mram_error.syndrome = mram_rsp_syndrome;
  end

  // SCRUB TARGET
  // Reads into an MSHR (scrub and atomic reads of the L2 copy) do not ask for another scrub.
  logic mram_demand;

  assign mram_demand = !(mram_rsp_tag[MRAM_TAG_EVICT] && mram_rsp_tag[MRAM_TAG_MSHR]);

  always_comb begin
    scrub_valid = 1'b0;
    scrub_line  = sram_error.line;
    scrub_way   = sram_error.way;
    if (sram_error.valid && sram_error.kind == ERR_CORRECTED && sram_demand) begin
      scrub_valid = 1'b1;
    end else if (mram_error.valid && mram_error.kind == ERR_CORRECTED && mram_demand) begin
      scrub_valid = 1'b1;
      scrub_line  = mram_error.line;
      scrub_way   = mram_error.way;
    end
  end

  // REPORT QUEUE
  // Up to three errors can meet in one cycle. They leave one per cycle in the order row, SRAM,
  // MRAM, so each reaches the log and its count. A report that finds the queue full is dropped
  // and counted on lost, so that the log still counts it.
  err_report_t [QUEUE_DEPTH-1:0] queue;
  logic [QUEUE_W:0] count;
  logic [QUEUE_W-1:0] head;
  err_report_t [2:0] incoming;
  logic [2:0] push;
  logic [2:0][QUEUE_W-1:0] push_index;
  logic [QUEUE_W:0] count_next;
  logic [1:0] dropped;
  logic pop;

  assign incoming = {mram_error, sram_error, row_error};
  assign pop = count != '0;

  always_comb begin
    count_next = count - (QUEUE_W + 1)'(pop);
    dropped = '0;
    for (int i = 0; i < 3; i++) begin
      push[i] = incoming[i].valid && count_next != (QUEUE_W + 1)'(QUEUE_DEPTH);
      push_index[i] = head + QUEUE_W'(pop) + QUEUE_W'(count_next);
      if (push[i]) count_next = count_next + (QUEUE_W + 1)'(1);
      if (incoming[i].valid && !push[i]) dropped = dropped + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
      head  <= '0;
    end else begin
      count <= count_next;
      head  <= head + QUEUE_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < 3; i++) if (push[i]) queue[push_index[i]] <= incoming[i];
  end

  // A drop count is held like a report, so a gated bank never repeats it.
  assign pending = count != '0 || report.valid || lost != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report <= '0;
      lost   <= '0;
    end else begin
      report <= pop ? queue[head] : '0;
      lost   <= dropped;
    end
  end

endmodule
