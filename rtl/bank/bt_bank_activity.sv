// Initialization walk, bank readiness, and the activity and step status for power and maintenance.
module bt_bank_activity
  import bt_pkg::*;
  import bt_bank_pkg::*;
#(
    parameter  int SETS          = 1024,
    localparam int SF_SET_W      = $clog2(SETS) - 2,
    localparam int WALK          = (SETS > PLACE_ENTRIES) ? SETS : PLACE_ENTRIES,
    localparam int WALK_W        = $clog2(WALK + 1),
    localparam int EVENT_SPACE_W = $clog2(EVENT_FIFO_DEPTH) + 1,
    localparam int MRAM_SPACE_W  = $clog2(MRAM_WQ_ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,

    // initialization walk and readiness
    output logic              walking,
    output logic [WALK_W-1:0] walk_index,
    output logic              walk_done,
    input  logic              restore_busy,
    output logic              bank_ready,

    // pipeline
    input logic                                           p1_valid,
    input logic                                           p2_valid,
    input logic                                           p3_valid,
    input logic                                           p4_valid,
    input logic                                           p5_valid,
    input source_e                                        p4_source,
    input logic                                           p4_step_maint,
    input logic      [       SF_SET_W-1:0]                p4_sf_set,
    input logic                                           p4_commit,
    input logic                                           p4_backinv_alloc,
    input logic                                           p4_evict,
    input logic      [        SF_WAYS-1:0]                p4_sf_valid,
    input logic      [        SF_WAYS-1:0][NUM_CORES-1:0] p4_sf_presence,
    // Records arrive whole, and only the valid and way fields are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input mshr_t     [          MSHRS-1:0]                mshr,
    input mshr_cmd_t                                      p4_mshr_cmd,
    input backinv_t  [BACKINV_ENTRIES-1:0]                backinv,
    /* verilator lint_on UNUSEDSIGNAL */

    // tables and queues
    input logic [ EVICT_ENTRIES-1:0]                  evict_valid,
    input logic [   AWR_ENTRIES-1:0]                  await_valid,
    input logic [REPLAY_ENTRIES-1:0]                  replay_valid,
    input logic                                       refetch_busy,
    input logic                                       refetch_drop,
    input logic                                       refetch_read,
    input logic                                       mram_write_pushed,
    input logic [  MRAM_SPACE_W-1:0]                  mram_occupancy,
    input logic [  MRAM_SPACE_W-1:0]                  mram_rd_space,
    input logic                                       migrate_idle,
    input logic [     NUM_CORES-1:0]                  head_valid,
    input logic                                       srsp_head_valid,
    input logic                                       scrub_valid,
    input logic                                       report_pending,
    input logic [ EVENT_SPACE_W-1:0]                  event_free,
    input logic [     NUM_CORES-1:0][EGRESS_SLOT_W:0] egress_free,
    input logic [   WRITE_SEQ_W-1:0]                  next_write_seq,
    input logic [   WRITE_SEQ_W-1:0]                  write_done_count,

    // power sequencer
    input  logic                  quiesce_req,
    output logic                  bank_idle,
    output logic                  quiesced,
    input  logic [ SRAM_WAYS-1:0] pair_migrating,
    output logic [SRAM_PAIRS-1:0] pair_busy,
    output logic                  sf_empty,
    output logic                  steps_idle,
    output logic                  step_ready,

    // maintenance
    output logic op_room,
    output logic op_ready,
    output logic op_done
);

  // INITIALIZATION WALK
  // Every tag, way-state, replacement, filter and decision entry is written before the pipeline
  // runs. The ports become ready afterwards, once no tag restore is running.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_index <= '0;
      walking <= 1'b1;
      walk_done <= 1'b0;
    end else if (walking) begin
      walk_index <= walk_index + WALK_W'(1);
      if (walk_index == WALK_W'(WALK - 1)) begin
        walking   <= 1'b0;
        walk_done <= 1'b1;
      end
    end
  end

  // ACTIVITY
  // The clock must run for a request, a snoop response, a decision update and every input of
  // the power and maintenance ports, because an idle bank has nothing else to wake it.
  logic pipe_busy;
  logic tables_busy;
  logic queues_busy;
  logic step_commit;

  // The MRAM controller counts a write one cycle after the push, so the push itself counts.
  always_comb begin
    pipe_busy = p1_valid || p2_valid || p3_valid || p4_valid || p5_valid;
    tables_busy = evict_valid != '0 || await_valid != '0 || replay_valid != '0 || refetch_busy
        || refetch_drop || refetch_read || mram_write_pushed || mram_occupancy != '0
        || mram_rd_space != MRAM_SPACE_W'(MRAM_RQ_ENTRIES) || !migrate_idle;
    for (int m = 0; m < MSHRS; m++) if (mshr[m].valid) tables_busy = 1'b1;
    for (int b = 0; b < BACKINV_ENTRIES; b++) if (backinv[b].valid) tables_busy = 1'b1;
    queues_busy = head_valid != '0 || srsp_head_valid || scrub_valid || report_pending
        || event_free != EVENT_SPACE_W'(EVENT_FIFO_DEPTH);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (egress_free[c] != (EGRESS_SLOT_W + 1)'(EGRESS_DEPTH)) queues_busy = 1'b1;
    end
  end

  // A filter entry lists a line when it is valid with a holder.
  logic [SF_WAYS-1:0] sf_listed;

  always_comb begin
    for (int w = 0; w < SF_WAYS; w++) sf_listed[w] = p4_sf_valid[w] && p4_sf_presence[w] != '0;
  end

  // A by-address pass that sends snoops has not finished, and its operation runs again.
  assign step_commit = p4_valid && p4_source == SOURCE_STEP && p4_commit && !p4_backinv_alloc;
  assign step_ready = step_commit && !p4_step_maint;
  assign op_ready = step_commit && p4_step_maint;

  bt_bank_power #(
      .SETS(SETS)
  ) u_power (
      .clk             (clk),
      .rst_n           (rst_n),
      .walked          (walk_done),
      .restore_busy    (restore_busy),
      .bank_ready      (bank_ready),
      .pipe_busy       (pipe_busy),
      .tables_busy     (tables_busy),
      .queues_busy     (queues_busy),
      .quiesce_req     (quiesce_req),
      .bank_idle       (bank_idle),
      .quiesced        (quiesced),
      .mshr            (mshr),
      .p4_mshr_cmd     (p4_mshr_cmd),
      .pair_busy       (pair_busy),
      .pair_migrating  (pair_migrating),
      .sf_write        (p4_valid),
      .sf_write_set    (p4_sf_set),
      .sf_write_valid  (sf_listed),
      .sf_empty        (sf_empty),
      .step_commit     (step_commit),
      .step_maint      (p4_step_maint),
      .step_write      (p4_evict),
      .next_write_seq  (next_write_seq),
      .write_done_count(write_done_count),
      .steps_idle      (steps_idle),
      .op_room         (op_room),
      .op_done         (op_done)
  );

endmodule
