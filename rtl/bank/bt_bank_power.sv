// Status side of the power and maintenance hooks: readiness, idle, quiesce, pair use and step write-backs.
module bt_bank_power
  import bt_pkg::*;
  import bt_bank_pkg::*;
#(
    parameter  int SETS     = 1024,
    localparam int SF_SETS  = SETS / SF_SETS_DIVISOR,
    localparam int SF_SET_W = $clog2(SF_SETS)
) (
    input logic clk,
    input logic rst_n,

    // readiness
    input  logic walked,        // initialization walk finished
    input  logic restore_busy,
    output logic bank_ready,

    // activity
    input  logic pipe_busy,    // a pass in P1-P5
    input  logic tables_busy,  // MSHR, eviction, write response, back-invalidation, replay,
                               // refetch, step or MRAM queue entry
    input  logic queues_busy,  // input queues, egress streams or predictor event FIFO
    input  logic quiesce_req,
    output logic bank_idle,
    output logic quiesced,

    // way pairs
    // Records arrive whole, and only the way and allocation fields are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  mshr_t     [     MSHRS-1:0] mshr,
    input  mshr_cmd_t                  p4_mshr_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [ SRAM_WAYS-1:0] pair_migrating,  // SRAM ways named by a swap
    output logic      [SRAM_PAIRS-1:0] pair_busy,

    // filter rows written in P4
    input  logic                sf_write,
    input  logic [SF_SET_W-1:0] sf_write_set,
    input  logic [ SF_WAYS-1:0] sf_write_valid,  // entries that list a line
    output logic                sf_empty,

    // steps committed in P4
    input  logic                   step_commit,
    input  logic                   step_maint,        // from the maintenance port
    input  logic                   step_write,        // the step queued a write-back
    input  logic [WRITE_SEQ_W-1:0] next_write_seq,
    input  logic [WRITE_SEQ_W-1:0] write_done_count,
    output logic                   steps_idle,
    output logic                   op_room,           // a maintenance operation may start
    output logic                   op_done
);

  // READINESS
  // Ready rises once the walk has finished and no restore is running, and stays up.
  always_ff @(posedge clk) begin
    if (!rst_n) bank_ready <= 1'b0;
    else if (walked && !restore_busy) bank_ready <= 1'b1;
  end

  // IDLE AND QUIESCE
  // The step and operation records below still change after their last write response has
  // arrived, and op_done would stay high on a stopped clock, so they keep the bank busy.
  logic records_busy;

  assign bank_idle = bank_ready && !pipe_busy && !tables_busy && !queues_busy && !records_busy;
  assign quiesced  = quiesce_req && !pipe_busy && !tables_busy;

  // WAY PAIRS
  // A pair is in use while an MSHR, or the one P4 is allocating, or a swap names one of its
  // ways for a new line. An MSHR that holds a line already in the pair does not count, because
  // the drain step of that line waits for it anyway, and counting it would let traffic on the
  // line hold off the whole drain.
  always_comb begin
    pair_busy = '0;
    for (int m = 0; m < MSHRS; m++) begin
      if (mshr[m].valid && mshr[m].hold_way && mshr[m].allocate
          && mshr[m].way < WAY_W'(SRAM_WAYS)) begin
        pair_busy[mshr[m].way[1]] = 1'b1;
      end
    end
    if (p4_mshr_cmd.cmd == MSHR_CMD_ALLOC && p4_mshr_cmd.entry.hold_way
        && p4_mshr_cmd.entry.allocate && p4_mshr_cmd.entry.way < WAY_W'(SRAM_WAYS)) begin
      pair_busy[p4_mshr_cmd.entry.way[1]] = 1'b1;
    end
    for (int w = 0; w < SRAM_WAYS; w++) if (pair_migrating[w]) pair_busy[w/2] = 1'b1;
  end

  // FILTER OCCUPANCY
  // One bit per filter set, rewritten with every row, so the count can never drift.
  logic [SF_SETS-1:0] row_used;

  always_ff @(posedge clk) begin
    if (!rst_n) row_used <= '0;
    else if (sf_write) row_used[sf_write_set] <= sf_write_valid != '0;
  end

  assign sf_empty = row_used == '0;

  // STEP WRITE-BACKS
  // Writes complete in order, so the latest one of each port stands for all before it. Its
  // sequence number is the one the eviction entry takes in this cycle.
  logic [WRITE_SEQ_W-1:0] step_seq;
  logic power_pending;
  logic [WRITE_SEQ_W-1:0] power_seq;

  assign step_seq = next_write_seq - WRITE_SEQ_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      power_pending <= 1'b0;
    end else if (step_commit && step_write && !step_maint) begin
      power_pending <= 1'b1;
      power_seq <= step_seq;
    end else if (power_pending && write_done(power_seq, write_done_count)) begin
      power_pending <= 1'b0;
    end
  end

  // MAINTENANCE OPERATIONS
  // Every committed operation waits in order, with the sequence number of its write-back if it
  // has one, and gets its own op_done pulse when that write has its response. Only one
  // operation is in the pipeline at a time, so a free place when it starts is enough.
  localparam int OPS = 8;
  localparam int OPS_W = $clog2(OPS);

  logic [OPS-1:0] op_write;
  logic [OPS-1:0][WRITE_SEQ_W-1:0] op_seq;
  logic [OPS_W-1:0] op_head;
  logic [OPS_W-1:0] op_tail;
  logic [OPS_W:0] op_count;
  logic op_push;
  logic op_pop;

  assign op_push = step_commit && step_maint;
  assign op_pop = op_count != '0 && (!op_write[op_head] || write_done(
      op_seq[op_head], write_done_count
  ));
  assign op_room = op_count != (OPS_W + 1)'(OPS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_head  <= '0;
      op_tail  <= '0;
      op_count <= '0;
      op_done  <= 1'b0;
    end else begin
      op_head  <= op_head + OPS_W'(op_pop);
      op_tail  <= op_tail + OPS_W'(op_push);
      op_count <= op_count + (OPS_W + 1)'(op_push) - (OPS_W + 1)'(op_pop);
      op_done  <= op_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (op_push) begin
      op_write[op_tail] <= step_write;
      op_seq[op_tail]   <= step_seq;
    end
  end

  assign steps_idle   = !power_pending;
  assign records_busy = power_pending || op_count != '0 || op_done;

endmodule
