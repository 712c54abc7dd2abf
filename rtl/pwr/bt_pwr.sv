// Power sequencer: bank clock gating, way-pair gating, cluster power-down and restore.
module bt_pwr
  import bt_pkg::*;
#(
    parameter int SETS_PER_BANK = DEFAULT_SETS_PER_BANK,
    localparam int SetW = $clog2(SETS_PER_BANK),
    localparam int TagW = LINE_ADDR_W - BANK_W - SetW
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION AND STATUS
    input  pwr_cfg_t                            cfg,
    input  logic     [                     2:0] retry_limit,
    input  logic                                maint_busy,
    output logic                                pwr_busy,
    output logic                                restore_error,
    output logic                                l2_restored,
    output logic     [NUM_BANKS*SRAM_PAIRS-1:0] pair_status,

    // POWER CONTROLLER
    input  logic                            pwr_req,
    output logic                            pwr_accept,
    output logic                            pwr_deny,
    output logic [NUM_BANKS*SRAM_PAIRS-1:0] sram_pair_pwr_en,

    // TRAFFIC
    input logic [NUM_CORES-1:0]                core_req_valid,
    input logic [NUM_BANKS-1:0]                bank_req_valid,   // ingress presents a request
    input logic [NUM_BANKS-1:0][NUM_CORES-1:0] bank_req_credit,
    input logic [NUM_BANKS-1:0]                bank_wake,        // wake sources outside bt_pwr

    // BANKS
    output logic         [NUM_BANKS-1:0] bank_clock_en,
           bt_pwr_if.pwr                 pwr_if       [NUM_BANKS]
);

  localparam int QueueW = $clog2(NUM_CORES * INPUT_QUEUE_DEPTH + 1);

  typedef enum logic [2:0] {
    PWR_IDLE,
    PWR_DENY,
    PWR_QUIESCE,
    PWR_DRAIN_START,
    PWR_DRAIN,
    PWR_CHECKPOINT,
    PWR_ACCEPT,
    PWR_ABORT
  } pwr_state_e;

  pwr_state_e                             state_q;
  logic       [NUM_BANKS-1:0]             quiesced;
  logic       [NUM_BANKS-1:0]             sf_empty;
  logic       [NUM_BANKS-1:0]             steps_idle;
  logic       [NUM_BANKS-1:0]             walk_busy;
  logic       [NUM_BANKS-1:0]             shadow_ready;
  logic       [NUM_BANKS-1:0]             shadow_sealed;
  logic       [NUM_BANKS-1:0]             shadow_failed;
  logic       [NUM_BANKS-1:0]             restore_busy;
  logic       [NUM_BANKS-1:0]             restored;
  logic       [NUM_BANKS-1:0]             set_error;
  logic       [NUM_BANKS-1:0]             pair_moving;
  logic       [NUM_BANKS-1:0]             queue_empty;
  logic                                   quiesce_req;
  logic                                   drain_valid;
  logic                                   checkpoint_start;
  logic                                   abort;
  logic                                   intrusion;
  logic                                   deny_now;
  logic                                   wake_done;

  // INPUT-QUEUE OCCUPANCY
  // Requests that wait in a bank's input queues are not covered by quiesced, so they are
  // counted here from the requests presented and the credits returned.
  logic       [NUM_BANKS-1:0][QueueW-1:0] queue_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        queue_q[b] <= queue_q[b] + QueueW'(bank_req_valid[b]) -
            QueueW'($countones(bank_req_credit[b]));
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_queue
    assign queue_empty[b] = queue_q[b] == '0;
  end

  // CLUSTER SEQUENCE
  assign wake_done = !(|restore_busy);
  assign intrusion = |core_req_valid || |bank_req_valid;
  assign deny_now  = intrusion || !(&queue_empty) || !(&sf_empty) || maint_busy || |pair_moving;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= PWR_IDLE;
    end else begin
      case (state_q)
        PWR_IDLE: begin
          if (pwr_req && wake_done) state_q <= deny_now ? PWR_DENY : PWR_QUIESCE;
        end
        PWR_DENY: begin
          if (!pwr_req) state_q <= PWR_IDLE;
        end
        PWR_QUIESCE: begin
          if (!pwr_req || intrusion) begin
            state_q <= PWR_ABORT;
          end else if (&quiesced) begin
            state_q <= &sf_empty && &queue_empty ? PWR_DRAIN_START : PWR_ABORT;
          end
        end
        PWR_DRAIN_START: begin
          state_q <= PWR_DRAIN;
        end
        PWR_DRAIN: begin
          if (!pwr_req || intrusion) begin
            state_q <= PWR_ABORT;
          end else if (!(|walk_busy) && &steps_idle && &quiesced) begin
            state_q <= PWR_CHECKPOINT;
          end
        end
        PWR_CHECKPOINT: begin
          if (!pwr_req || intrusion || |shadow_failed) begin
            state_q <= PWR_ABORT;
          end else if (&shadow_sealed) begin
            state_q <= PWR_ACCEPT;
          end
        end
        PWR_ACCEPT: begin
          if (!pwr_req) state_q <= PWR_ABORT;
        end
        PWR_ABORT: begin
          if (&shadow_ready && !(|walk_busy)) state_q <= pwr_req ? PWR_DENY : PWR_IDLE;
        end
        default: state_q <= PWR_IDLE;
      endcase
    end
  end

  // Every walker is idle here, because pair transitions are excluded, so each takes its drain
  // job in this one cycle.
  assign drain_valid = state_q == PWR_DRAIN_START;
  assign checkpoint_start = state_q == PWR_DRAIN && !(|walk_busy) && &steps_idle && &quiesced &&
                            pwr_req && !intrusion;
  assign abort = state_q == PWR_ABORT;
  assign quiesce_req = state_q != PWR_IDLE && state_q != PWR_DENY;

  assign pwr_accept = state_q == PWR_ACCEPT;
  assign pwr_deny = state_q == PWR_DENY;
  assign pwr_busy = state_q != PWR_IDLE || !wake_done || |pair_moving;
  assign l2_restored = |restored;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restore_error <= 1'b0;
    end else begin
      restore_error <= |set_error;
    end
  end

  // BANKS
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic                       pair_job_valid;
    logic                       pair_job_ready;
    maint_op_e                  pair_job_op;
    logic      [      SetW-1:0] pair_job_set_first;
    logic      [      SetW-1:0] pair_job_set_last;
    logic      [     WAY_W-1:0] pair_job_way_first;
    logic      [     WAY_W-1:0] pair_job_way_last;
    logic                       clean_valid;
    logic                       clean_ready;
    logic      [      SetW-1:0] clean_set_first;
    logic      [      SetW-1:0] clean_set_last;
    logic                       job_valid;
    logic                       job_ready;
    maint_op_e                  job_op;
    logic      [      SetW-1:0] job_set_first;
    logic      [      SetW-1:0] job_set_last;
    logic      [     WAY_W-1:0] job_way_first;
    logic      [     WAY_W-1:0] job_way_last;
    logic                       quiesce_q;
    logic                       restore_busy_q;
    logic      [SRAM_PAIRS-1:0] pair_off_q;
    logic                       wake;

    assign quiesced[b]   = pwr_if[b].quiesced;
    assign sf_empty[b]   = pwr_if[b].sf_empty;
    assign steps_idle[b] = pwr_if[b].steps_idle;

    // CLOCK GATE
    // The bank must see every change of the levels below, so a change is a wake source.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        quiesce_q      <= 1'b0;
        restore_busy_q <= 1'b1;
        pair_off_q     <= '0;
      end else begin
        quiesce_q      <= quiesce_req;
        restore_busy_q <= restore_busy[b];
        pair_off_q     <= pwr_if[b].pair_off_req;
      end
    end

    assign wake = bank_wake[b] || pwr_if[b].step_valid || pwr_if[b].tag_rd_valid ||
                  pwr_if[b].tag_wr_valid || quiesce_req || quiesce_q || restore_busy[b] ||
                  restore_busy_q || pwr_if[b].pair_off_req != pair_off_q;

    bt_pwr_gate u_gate (
        .clk      (clk),
        .rst_n    (rst_n),
        .gate_en  (cfg.clock_gate_en),
        .gate_idle(cfg.gate_idle),
        .bank_idle(pwr_if[b].bank_idle),
        .wake     (wake),
        .clock_en (bank_clock_en[b])
    );

    assign pwr_if[b].wake         = bank_clock_en[b];
    assign pwr_if[b].quiesce_req  = quiesce_req;
    assign pwr_if[b].restore_busy = restore_busy[b];

    // WAY PAIRS
    bt_pwr_pair #(
        .SETS (SETS_PER_BANK),
        .SET_W(SetW)
    ) u_pair (
        .clk          (clk),
        .rst_n        (rst_n),
        .pair_gate    (cfg.pair_gate[b*SRAM_PAIRS+:SRAM_PAIRS]),
        .hold         (state_q != PWR_IDLE || pwr_req || !wake_done),
        .pair_off_req (pwr_if[b].pair_off_req),
        .pair_busy    (pwr_if[b].pair_busy),
        .power_en     (sram_pair_pwr_en[b*SRAM_PAIRS+:SRAM_PAIRS]),
        .pair_status  (pair_status[b*SRAM_PAIRS+:SRAM_PAIRS]),
        .moving       (pair_moving[b]),
        .job_valid    (pair_job_valid),
        .job_ready    (pair_job_ready),
        .job_op       (pair_job_op),
        .job_set_first(pair_job_set_first),
        .job_set_last (pair_job_set_last),
        .job_way_first(pair_job_way_first),
        .job_way_last (pair_job_way_last),
        .walk_busy    (walk_busy[b]),
        .steps_idle   (steps_idle[b])
    );

    // STEP JOBS
    // Drain first, then clean jobs of failed shadow words, then pair jobs. The three never
    // overlap in practice, but a fixed order keeps each handshake simple.
    always_comb begin
      job_valid = 1'b0;
      job_op = MAINT_CLEAN_INV_SET_WAY;
      job_set_first = '0;
      job_set_last = SetW'(SETS_PER_BANK - 1);
      job_way_first = '0;
      job_way_last = WAY_W'(SRAM_WAYS - 1);
      if (drain_valid) begin
        job_valid = 1'b1;
      end else if (clean_valid) begin
        job_valid = 1'b1;
        job_op = MAINT_CLEAN_SET_WAY;
        job_set_first = clean_set_first;
        job_set_last = clean_set_last;
        job_way_first = WAY_W'(SRAM_WAYS);
        job_way_last = WAY_W'(NUM_WAYS - 1);
      end else if (pair_job_valid) begin
        job_valid = 1'b1;
        job_op = pair_job_op;
        job_set_first = pair_job_set_first;
        job_set_last = pair_job_set_last;
        job_way_first = pair_job_way_first;
        job_way_last = pair_job_way_last;
      end
    end

    assign clean_ready    = job_ready && !drain_valid;
    assign pair_job_ready = job_ready && !drain_valid && !clean_valid;

    bt_pwr_walk #(
        .SET_W(SetW)
    ) u_walk (
        .clk          (clk),
        .rst_n        (rst_n),
        .job_valid    (job_valid),
        .job_ready    (job_ready),
        .job_op       (job_op),
        .job_set_first(job_set_first),
        .job_set_last (job_set_last),
        .job_way_first(job_way_first),
        .job_way_last (job_way_last),
        .abort        (abort),
        .busy         (walk_busy[b]),
        .step_valid   (pwr_if[b].step_valid),
        .step_ready   (pwr_if[b].step_ready),
        .step_op      (pwr_if[b].step_op),
        .step_set     (pwr_if[b].step_set),
        .step_way     (pwr_if[b].step_way)
    );

    // TAG SHADOW
    bt_pwr_shadow #(
        .SETS (SETS_PER_BANK),
        .SET_W(SetW),
        .TAG_W(TagW)
    ) u_shadow (
        .clk               (clk),
        .rst_n             (rst_n),
        .bank_id           (BANK_W'(b)),
        .retry_limit       (retry_limit),
        .checkpoint_start  (checkpoint_start),
        .abort             (abort),
        .ready             (shadow_ready[b]),
        .sealed            (shadow_sealed[b]),
        .failed            (shadow_failed[b]),
        .restore_busy      (restore_busy[b]),
        .restored          (restored[b]),
        .restore_error     (set_error[b]),
        .clean_valid       (clean_valid),
        .clean_ready       (clean_ready),
        .clean_set_first   (clean_set_first),
        .clean_set_last    (clean_set_last),
        .walk_busy         (walk_busy[b]),
        .steps_idle        (steps_idle[b]),
        .tag_rd_valid      (pwr_if[b].tag_rd_valid),
        .tag_rd_ready      (pwr_if[b].tag_rd_ready),
        .tag_rd_set        (pwr_if[b].tag_rd_set),
        .tag_rsp_valid     (pwr_if[b].tag_rsp_valid),
        .tag_rsp_tag       (pwr_if[b].tag_rsp_tag),
        .tag_rsp_line_valid(pwr_if[b].tag_rsp_line_valid),
        .tag_rsp_dirty     (pwr_if[b].tag_rsp_dirty),
        .tag_rsp_poison    (pwr_if[b].tag_rsp_poison),
        .tag_rsp_retired   (pwr_if[b].tag_rsp_retired),
        .tag_wr_valid      (pwr_if[b].tag_wr_valid),
        .tag_wr_ready      (pwr_if[b].tag_wr_ready),
        .tag_wr_set        (pwr_if[b].tag_wr_set),
        .tag_wr_tag        (pwr_if[b].tag_wr_tag),
        .tag_wr_line_valid (pwr_if[b].tag_wr_line_valid),
        .tag_wr_dirty      (pwr_if[b].tag_wr_dirty),
        .tag_wr_poison     (pwr_if[b].tag_wr_poison),
        .tag_wr_retired    (pwr_if[b].tag_wr_retired)
    );
  end

endmodule
