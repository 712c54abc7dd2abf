// Off and on sequences of the two SRAM way pairs of one bank.
module bt_pwr_pair
  import bt_pkg::*;
#(
    parameter int SETS  = 1024,
    parameter int SET_W = 10
) (
    input logic clk,
    input logic rst_n,

    input  logic [SRAM_PAIRS-1:0] pair_gate,     // PAIR_GATE bits of this bank
    input  logic                  hold,          // a power-down or restore is in progress
    output logic [SRAM_PAIRS-1:0] pair_off_req,
    input  logic [SRAM_PAIRS-1:0] pair_busy,
    output logic [SRAM_PAIRS-1:0] power_en,
    output logic [SRAM_PAIRS-1:0] pair_status,
    output logic                  moving,        // a transition is in progress

    // STEP JOBS
    output logic                  job_valid,
    input  logic                  job_ready,
    output maint_op_e             job_op,
    output logic      [SET_W-1:0] job_set_first,
    output logic      [SET_W-1:0] job_set_last,
    output logic      [WAY_W-1:0] job_way_first,
    output logic      [WAY_W-1:0] job_way_last,
    input  logic                  walk_busy,
    input  logic                  steps_idle
);

  typedef enum logic [2:0] {
    PAIR_IDLE,
    PAIR_OFF_DRAIN_WAIT,  // pair out of allocation, waiting for pair_busy to fall
    PAIR_OFF_JOB,
    PAIR_OFF_RUN,
    PAIR_ON_JOB,
    PAIR_ON_RUN
  } pair_state_e;

  pair_state_e                  state_q;
  logic                         pair_q;  // pair in transition
  logic        [SRAM_PAIRS-1:0] off_req_q;
  logic        [SRAM_PAIRS-1:0] power_en_q;
  logic        [SRAM_PAIRS-1:0] status_q;
  logic        [SRAM_PAIRS-1:0] turn_off;
  logic        [SRAM_PAIRS-1:0] turn_on;
  logic                         start;
  logic                         start_pair;
  logic                         walk_done;

  assign turn_off   = pair_gate & ~status_q;
  assign turn_on    = ~pair_gate & status_q;
  assign walk_done  = !walk_busy && steps_idle;

  // NEXT TRANSITION
  // Pair 0 goes first. Only the pair that starts is touched, because the other one's request
  // may be withdrawn before its turn.
  assign start      = !hold && (turn_off | turn_on) != '0;
  assign start_pair = !(turn_off[0] || turn_on[0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q    <= PAIR_IDLE;
      pair_q     <= 1'b0;
      off_req_q  <= '0;
      power_en_q <= '1;
      status_q   <= '0;
    end else begin
      case (state_q)
        PAIR_IDLE: begin
          if (start) begin
            pair_q <= start_pair;
            if (turn_off[start_pair]) begin
              state_q               <= PAIR_OFF_DRAIN_WAIT;
              off_req_q[start_pair] <= 1'b1;
            end else begin
              state_q                <= PAIR_ON_JOB;
              power_en_q[start_pair] <= 1'b1;
            end
          end
        end
        PAIR_OFF_DRAIN_WAIT: begin
          if (!pair_busy[pair_q]) state_q <= PAIR_OFF_JOB;
        end
        PAIR_OFF_JOB: begin
          if (job_ready) state_q <= PAIR_OFF_RUN;
        end
        PAIR_OFF_RUN: begin
          if (walk_done) begin
            state_q            <= PAIR_IDLE;
            power_en_q[pair_q] <= 1'b0;
            status_q[pair_q]   <= 1'b1;
          end
        end
        PAIR_ON_JOB: begin
          if (job_ready) state_q <= PAIR_ON_RUN;
        end
        PAIR_ON_RUN: begin
          if (walk_done) begin
            state_q           <= PAIR_IDLE;
            off_req_q[pair_q] <= 1'b0;
            status_q[pair_q]  <= 1'b0;
          end
        end
        default: state_q <= PAIR_IDLE;
      endcase
    end
  end

  assign pair_off_req = off_req_q;
  assign power_en = power_en_q;
  assign pair_status = status_q;
  assign moving = state_q != PAIR_IDLE;

  // JOBS
  // Off drains the pair's lines to memory. On invalidates tags left unknown by the power-up.
  assign job_valid = state_q == PAIR_OFF_JOB || state_q == PAIR_ON_JOB;
  assign job_op = state_q == PAIR_OFF_JOB ? MAINT_CLEAN_INV_SET_WAY : MAINT_INVALIDATE_SET_WAY;
  assign job_set_first = '0;
  assign job_set_last = SET_W'(SETS - 1);
  assign job_way_first = WAY_W'({pair_q, 1'b0});
  assign job_way_last = WAY_W'({pair_q, 1'b1});

endmodule
