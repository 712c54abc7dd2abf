// Set/way step walker of one bank: one step per cycle over a range of sets and ways.
module bt_pwr_walk
  import bt_pkg::*;
#(
    parameter int SET_W = 10
) (
    input logic clk,
    input logic rst_n,

    // JOB
    input  logic                  job_valid,
    output logic                  job_ready,
    input  maint_op_e             job_op,
    input  logic      [SET_W-1:0] job_set_first,
    input  logic      [SET_W-1:0] job_set_last,
    input  logic      [WAY_W-1:0] job_way_first,
    input  logic      [WAY_W-1:0] job_way_last,
    input  logic                  abort,          // end the job at its next step
    output logic                  busy,

    // STEPS
    output logic                  step_valid,
    input  logic                  step_ready,
    output maint_op_e             step_op,
    output logic      [SET_W-1:0] step_set,
    output logic      [WAY_W-1:0] step_way
);

  logic                  active_q;
  maint_op_e             op_q;
  logic      [SET_W-1:0] set_q;
  logic      [SET_W-1:0] set_last_q;
  logic      [WAY_W-1:0] way_q;
  logic      [WAY_W-1:0] way_first_q;
  logic      [WAY_W-1:0] way_last_q;
  logic                  step_taken;

  assign job_ready  = !active_q;
  assign busy       = active_q;
  assign step_taken = active_q && step_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (job_valid && job_ready) begin
      active_q <= 1'b1;
    end else if (step_taken && (abort || (way_q == way_last_q && set_q == set_last_q))) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (job_valid && job_ready) begin
      op_q        <= job_op;
      set_q       <= job_set_first;
      set_last_q  <= job_set_last;
      way_q       <= job_way_first;
      way_first_q <= job_way_first;
      way_last_q  <= job_way_last;
    end else if (step_taken) begin
      if (way_q == way_last_q) begin
        way_q <= way_first_q;
        set_q <= set_q + 1'b1;
      end else begin
        way_q <= way_q + 1'b1;
      end
    end
  end

  assign step_valid = active_q;
  assign step_op    = op_q;
  assign step_set   = set_q;
  assign step_way   = way_q;

endmodule
