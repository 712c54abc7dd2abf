// Patrol scrub of one bank: interval timer, patrol position and the scrub asked for by demand reads.
module bt_ecc_scrub
  import bt_pkg::*;
#(
    parameter  int SETS  = 1024,
    localparam int SET_W = $clog2(SETS)
) (
    input logic clk,
    input logic clk_free,  // ungated clock of the block
    input logic rst_n,

    // configuration
    input logic        enable,
    input logic [31:0] interval,
    input logic        stop,      // power-down quiesce

    // line whose demand read was corrected
    input logic                   target_valid,
    input logic [LINE_ADDR_W-1:0] target_line,
    input logic [      WAY_W-1:0] target_way,

    // scrub pass towards P0
    output logic                   pass_valid,
    output logic [LINE_ADDR_W-1:0] pass_line,   // set only for a patrol pass
    output logic [      WAY_W-1:0] pass_way,    // first way to look at, or the exact way
    output logic                   pass_exact,
    input  logic                   pass_take,

    // P4 of the scrub pass
    input logic             done,
    input logic             done_found,  // a valid way at or above pass_way was read
    input logic [WAY_W-1:0] done_way,

    output logic wake  // the bank clock must run for a scrub pass
);

  // INTERVAL
  // The count runs on the ungated clock, so a gated bank is scrubbed at the same rate. It
  // restarts when a patrol pass is taken and saturates at the interval. A take can only happen
  // at an edge of the bank clock, which is also an edge of the ungated one, because wake opens
  // the gate in the cycle the pass is offered.
  logic [31:0] count;
  logic due;

  assign due = count >= interval;

  always_ff @(posedge clk_free) begin
    if (!rst_n) begin
      count <= '0;
    end else if (!enable) begin
      count <= '0;
    end else if (pass_take && !pass_exact) begin
      count <= '0;
    end else if (!due) begin
      count <= count + 32'd1;
    end
  end

  // DEMAND TARGET
  // One target is kept. A newer one while it waits is dropped, and the patrol reaches its line
  // in order.
  logic target_pending;
  logic [LINE_ADDR_W-1:0] target_line_q;
  logic [WAY_W-1:0] target_way_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      target_pending <= 1'b0;
    end else if (!enable) begin
      target_pending <= 1'b0;
    end else if (pass_take && pass_exact) begin
      target_pending <= 1'b0;
    end else if (target_valid && !target_pending) begin
      target_pending <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (target_valid && !target_pending) begin
      target_line_q <= target_line;
      target_way_q  <= target_way;
    end
  end

  // PATROL POSITION
  // A patrol pass reads the first valid way from its position on. The next pass starts after
  // that way, or at the next set when none was found.
  logic [SET_W-1:0] set;
  logic [WAY_W-1:0] way;
  logic in_flight;
  logic in_flight_patrol;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set <= '0;
      way <= '0;
      in_flight <= 1'b0;
      in_flight_patrol <= 1'b0;
    end else begin
      if (pass_take) begin
        in_flight <= 1'b1;
        in_flight_patrol <= !pass_exact;
      end
      if (done) begin
        in_flight <= 1'b0;
        if (in_flight_patrol) begin
          if (done_found && done_way != WAY_W'(NUM_WAYS - 1)) begin
            way <= done_way + WAY_W'(1);
          end else begin
            way <= '0;
            set <= set + SET_W'(1);
          end
        end
      end
    end
  end

  // PASS
  always_comb begin
    pass_valid = enable && !stop && !in_flight && (target_pending || due);
    pass_exact = target_pending;
    pass_line = '0;
    pass_line[2+:SET_W] = set;
    pass_way = way;
    if (target_pending) begin
      pass_line = target_line_q;
      pass_way  = target_way_q;
    end
  end

  assign wake = pass_valid;

endmodule
