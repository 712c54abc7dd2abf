// Event counts, patrol scrub and error reports of one bank.
module bt_bank_reports
  import bt_pkg::*;
  import bt_bank_pkg::*;
#(
    parameter int SETS = 1024
) (
    input logic clk,
    input logic clk_free,  // ungated clock of the block
    input logic rst_n,

    // P3 row checks and P4 pass
    input logic         p3_valid,
    input logic         row_state_corrected,
    input logic         row_state_uncorrectable,
    input logic         sf_corrected,
    input logic         sf_uncorrectable,
    input logic         p4_valid,
    input bank_events_t q_events,

    // other event sources
    input logic                      migrate_event,
    input logic [MRAM_SUBARRAYS-1:0] mram_event_write,
    input logic [MRAM_SUBARRAYS-1:0] mram_event_read,
    input logic                      sram_read,
    input logic                      sram_write,
    input logic                      mem_read,
    input logic                      mram_event_corrected,
    input logic                      mram_event_uncorrectable,
    input logic                      demand_read,
    input logic                      array_stall,
    input logic                      place_stall,
    input logic                      sram_corrected,
    input logic                      sram_uncorrectable,

    // P4 read errors
    input err_report_t row_error,
    input err_report_t sram_error,
    input logic        sram_demand,

    // MRAM reads and responses
    input logic                          mram_issue,
    input logic        [ MRAM_TAG_W-1:0] mram_issue_tag,
    input logic        [LINE_ADDR_W-1:0] mram_issue_line,
    input logic        [ MRAM_WAY_W-1:0] mram_issue_way,
    input logic                          mram_rsp_valid,
    input logic        [ MRAM_TAG_W-1:0] mram_rsp_tag,
    input ecc_status_e                   mram_rsp_status,
    input logic        [           15:0] mram_rsp_syndrome,

    // patrol scrub
    input  logic                   scrub_enable,
    input  logic [           31:0] scrub_interval,
    input  logic                   scrub_stop,
    output logic                   scrub_valid,
    output logic [LINE_ADDR_W-1:0] scrub_line,
    output logic [      WAY_W-1:0] scrub_way,
    output logic                   scrub_exact,
    input  logic                   scrub_take,
    input  logic                   scrub_done,
    input  logic                   scrub_done_found,
    input  logic [      WAY_W-1:0] scrub_done_way,
    output logic                   scrub_wake,

    output bank_events_t       events,
    output err_report_t        err_report,
    output logic         [1:0] err_lost,
    output logic               report_pending
);

  // EVENTS
  logic p4_row_corrected;
  logic p4_row_uncorrectable;
  logic row_corrected;
  logic row_uncorrectable;
  logic sram_line_corrected;
  logic sram_line_uncorrectable;

  always_ff @(posedge clk) begin
    p4_row_corrected <= p3_valid && (row_state_corrected || sf_corrected);
    p4_row_uncorrectable <= p3_valid && (row_state_uncorrectable || sf_uncorrectable);
  end

  always_comb begin
    events = p4_valid ? q_events : '0;
    events.migration = migrate_event;
    events.mram_writes = 3'($countones(mram_event_write));
    events.mram_reads = 3'($countones(mram_event_read));
    events.sram_read = sram_read;
    events.sram_write = sram_write;
    events.mem_read = mem_read;
    events.demand_miss = demand_read;
    events.array_stall = array_stall;
    events.place_stall = place_stall;
    // The row, the SRAM line and the MRAM line each count once, with the kind of their error
    // report, so counters 12 and 13 rise with every report. The SRAM decoder keeps flagging the
    // last line read, so only a pass that read it counts.
    row_uncorrectable = events.ecc_uncorrectable != '0 || p4_row_uncorrectable;
    row_corrected = (events.ecc_corrected != '0 || p4_row_corrected) && !row_uncorrectable;
    sram_line_uncorrectable = sram_error.valid && sram_uncorrectable;
    sram_line_corrected = sram_error.valid && sram_corrected && !sram_uncorrectable;
    events.ecc_corrected = 2'(row_corrected) + 2'(sram_line_corrected) + 2'(mram_event_corrected);
    events.ecc_uncorrectable = 2'(row_uncorrectable) + 2'(sram_line_uncorrectable)
        + 2'(mram_event_uncorrectable);
  end

  // PATROL SCRUB
  logic scrub_target_valid;
  logic [LINE_ADDR_W-1:0] scrub_target_line;
  logic [WAY_W-1:0] scrub_target_way;

  bt_ecc_scrub #(
      .SETS(SETS)
  ) u_scrub (
      .clk         (clk),
      .clk_free    (clk_free),
      .rst_n       (rst_n),
      .enable      (scrub_enable),
      .interval    (scrub_interval),
      .stop        (scrub_stop),
      .target_valid(scrub_target_valid),
      .target_line (scrub_target_line),
      .target_way  (scrub_target_way),
      .pass_valid  (scrub_valid),
      .pass_line   (scrub_line),
      .pass_way    (scrub_way),
      .pass_exact  (scrub_exact),
      .pass_take   (scrub_take),
      .done        (scrub_done),
      .done_found  (scrub_done_found),
      .done_way    (scrub_done_way),
      .wake        (scrub_wake)
  );

  // ERROR REPORTS
  bt_bank_errors u_errors (
      .clk              (clk),
      .rst_n            (rst_n),
      .row_error        (row_error),
      .sram_error       (sram_error),
      .sram_demand      (sram_demand),
      .mram_issue       (mram_issue),
      .mram_issue_tag   (mram_issue_tag),
      .mram_issue_line  (mram_issue_line),
      .mram_issue_way   (WAY_W'(SRAM_WAYS) + WAY_W'(mram_issue_way)),
      .mram_rsp_valid   (mram_rsp_valid),
      .mram_rsp_tag     (mram_rsp_tag),
      .mram_rsp_status  (mram_rsp_status),
      .mram_rsp_syndrome(mram_rsp_syndrome),
      .report           (err_report),
      .lost             (err_lost),
      .pending          (report_pending),
      .scrub_valid      (scrub_target_valid),
      .scrub_line       (scrub_target_line),
      .scrub_way        (scrub_target_way)
  );

endmodule
