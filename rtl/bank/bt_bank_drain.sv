// Refusals of one source of set/way steps, and the way whose new requests wait behind its step.
module bt_bank_drain
  import bt_pkg::*;
  import bt_bank_pkg::*;
#(
    parameter  int SETS  = 1024,
    localparam int SET_W = $clog2(SETS)
) (
    input logic clk,
    input logic rst_n,

    input logic step_offered,  // the source presents a step

    // P4 pass of a step of this source
    // The pass arrives whole, and only its set and way are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input pass_t pass,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  step_pass,
    input logic  step_commit,

    output step_bound_t first,
    output logic        done    // requests waiting behind the step may go
);

  localparam int REFUSALS = 8;
  localparam int COUNT_W = $clog2(REFUSALS + 1);

  // REFUSAL COUNT
  // The source presents one step until it is taken, so every refusal counted here is of the
  // same step. A withdrawn step lets its waiting requests go as a committed one does.
  logic [COUNT_W-1:0] refusals;
  logic [SET_W-1:0] first_set;
  logic [WAY_W-1:0] first_way;
  logic ended;

  assign ended = (step_pass && step_commit) || !step_offered;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refusals <= '0;
    end else if (ended) begin
      refusals <= '0;
    end else if (step_pass && refusals != COUNT_W'(REFUSALS)) begin
      refusals <= refusals + COUNT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (step_pass && !step_commit) begin
      first_set <= pass.line[2+:SET_W];
      first_way <= pass.index[WAY_W-1:0];
    end
  end

  always_comb begin
    first = '0;
    first.valid = refusals == COUNT_W'(REFUSALS);
    first.line[2+:SET_W] = first_set;
    first.way = first_way;
  end

  assign done = first.valid && ended;

endmodule
