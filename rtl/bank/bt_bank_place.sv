// Bank copy of the placement decisions and the training-event queue to the predictor.
module bt_bank_place
  import bt_pkg::*;
  import bt_bank_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          bt_place_if.bank place_if,

    // initialization walk
    input logic                   init_valid,
    input logic [SIG_INDEX_W-1:0] init_index,

    // P0 read, P3 view
    input  logic                              read_valid,
    input  logic            [SIG_INDEX_W-1:0] read_index,
    output place_decision_t                   decision,

    // P5 eviction event of a dropped demotion, then P4 events
    input  logic                                      drop_push,
    input  place_event_t                              drop_data,
    input  logic         [                       1:0] event_push,
    input  place_event_t [                       1:0] event_data,
    output logic         [$clog2(EVENT_FIFO_DEPTH):0] free_count,

    // bypass decisions, one in 16 of which allocates
    input  logic       bypass_tick,
    output logic [3:0] bypass_count
);

  localparam int PTR_W = $clog2(EVENT_FIFO_DEPTH);
  localparam int DECISION_W = $bits(place_decision_t);

  // DECISION ARRAY
  place_decision_t read_data;
  place_decision_t stage;

  bt_ram_1r1w #(
      .DEPTH(PLACE_ENTRIES),
      .WIDTH(DECISION_W)
  ) u_decisions (
      .clk      (clk),
      .rd_en_i  (read_valid),
      .rd_addr_i(read_index),
      .rd_data_o(read_data),
      .wr_en_i  (init_valid || place_if.update_valid),
      .wr_addr_i(init_valid ? init_index : place_if.update_index),
      .wr_data_i(init_valid ? '0 : place_if.update_decision)
  );

  always_ff @(posedge clk) begin
    stage <= read_data;
    decision <= stage;
  end

  // BYPASS COUNT
  always_ff @(posedge clk) begin
    if (!rst_n) bypass_count <= '0;
    else if (bypass_tick) bypass_count <= bypass_count + 4'd1;
  end

  // EVENT QUEUE
  place_event_t [EVENT_FIFO_DEPTH-1:0] queue;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W:0] count;
  logic pop;

  assign place_if.event_valid = count != '0;
  assign place_if.event_data = queue[read_ptr];
  assign pop = place_if.event_valid && place_if.event_ready;
  assign free_count = (PTR_W + 1)'(EVENT_FIFO_DEPTH) - count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr <= '0;
      write_ptr <= '0;
      count <= '0;
    end else begin
      write_ptr <= write_ptr + PTR_W'(drop_push) + PTR_W'(event_push[0])
          + PTR_W'(event_push[1]);
      if (pop) read_ptr <= read_ptr + PTR_W'(1);
      count <= count + (PTR_W + 1)'(drop_push) + (PTR_W + 1)'(event_push[0])
          + (PTR_W + 1)'(event_push[1]) - (PTR_W + 1)'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (drop_push) queue[write_ptr] <= drop_data;
    if (event_push[0]) queue[write_ptr+PTR_W'(drop_push)] <= event_data[0];
    if (event_push[1]) queue[write_ptr+PTR_W'(drop_push)+PTR_W'(event_push[0])] <= event_data[1];
  end

endmodule
