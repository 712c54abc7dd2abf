// Decision-update queues of the four slices, merged round robin into one stream for every bank.
module bt_place_update
  import bt_pkg::*;
  import bt_place_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic            [NUM_CORES-1:0]                    push,
    input  logic            [NUM_CORES-1:0][SLICE_INDEX_W-1:0] push_index,
    input  place_decision_t [NUM_CORES-1:0]                    push_decision,
    output logic            [NUM_CORES-1:0]                    full,

    output logic                              update_valid,
    output logic            [SIG_INDEX_W-1:0] update_index,
    output place_decision_t                   update_decision
);

  // SLICE QUEUES
  logic [NUM_CORES-1:0] head_valid;
  logic [NUM_CORES-1:0] pop;
  place_update_t [NUM_CORES-1:0] head;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_queue
    place_update_t entry;

    assign entry.index = {CORE_W'(core), push_index[core]};
    assign entry.decision = push_decision[core];

    bt_flop_fifo #(
        .T    (place_update_t),
        .DEPTH(UPDATE_FIFO_DEPTH)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push      (push[core]),
        .push_data (entry),
        .full      (full[core]),
        .pop       (pop[core]),
        .head_valid(head_valid[core]),
        .head      (head[core])
    );
  end

  // ARBITER
  logic [CORE_W-1:0] grant_index;
  logic grant_valid;

  bt_rr_arbiter #(
      .N(NUM_CORES)
  ) u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (head_valid),
      .advance    (1'b1),
      .grant      (pop),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  // OUTPUT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_valid <= 1'b0;
    end else begin
      update_valid <= grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid) begin
      update_index <= head[grant_index].index;
      update_decision <= head[grant_index].decision;
    end
  end

endmodule
