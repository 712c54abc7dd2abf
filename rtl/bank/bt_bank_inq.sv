// Per-core input queues and the snoop-response queue in front of the bank pipeline.
module bt_bank_inq
  import bt_pkg::*;
  import bt_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic bank_ready,

    // requests from the ingress
    input logic      req_valid,
    input bank_req_t req,

    // queue heads to P0
    output logic      [NUM_CORES-1:0] head_valid,
    output bank_req_t [NUM_CORES-1:0] head,
    input  logic      [NUM_CORES-1:0] pop,

    // snoop responses
    input  logic     srsp_valid,
    output logic     srsp_ready,
    input  snp_rsp_t srsp,
    output logic     srsp_head_valid,
    output snp_rsp_t srsp_head,
    input  logic     srsp_pop
);

  localparam int PTR_W = $clog2(INPUT_QUEUE_DEPTH);
  localparam int COUNT_W = $clog2(INPUT_QUEUE_DEPTH + 1);

  // REQUEST QUEUES
  // An arriving request goes straight to P0 when its queue is empty, to save the queue cycle.
  bank_req_t [NUM_CORES-1:0][INPUT_QUEUE_DEPTH-1:0] queue;
  logic [NUM_CORES-1:0][PTR_W-1:0] read_ptr;
  logic [NUM_CORES-1:0][PTR_W-1:0] write_ptr;
  logic [NUM_CORES-1:0][COUNT_W-1:0] count;
  logic [NUM_CORES-1:0] arrive;
  logic [NUM_CORES-1:0] store;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      arrive[c] = req_valid && bank_ready && (req.core == CORE_W'(c));
      head_valid[c] = (count[c] != '0) || arrive[c];
      head[c] = (count[c] != '0) ? queue[c][read_ptr[c]] : req;
      store[c] = arrive[c] && !(pop[c] && count[c] == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr <= '0;
      write_ptr <= '0;
      count <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (store[c]) write_ptr[c] <= write_ptr[c] + PTR_W'(1);
        if (pop[c] && count[c] != '0) read_ptr[c] <= read_ptr[c] + PTR_W'(1);
        count[c] <= count[c] + COUNT_W'(store[c]) - COUNT_W'(pop[c] && count[c] != '0);
      end
    end
  end

  // Every arriving request is written at the write pointer, which moves only when the request
  // stays. The entry write then waits for no pop, which comes late from P0 selection.
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (arrive[c]) queue[c][write_ptr[c]] <= req;
    end
  end

  // SNOOP RESPONSE QUEUE
  snp_rsp_t [SNOOP_FIFO_DEPTH-1:0] srsp_queue;
  logic srsp_read_ptr;
  logic srsp_write_ptr;
  logic [1:0] srsp_count;
  logic srsp_push;

  assign srsp_ready = bank_ready && (srsp_count != 2'(SNOOP_FIFO_DEPTH));
  assign srsp_push = srsp_valid && srsp_ready;
  assign srsp_head_valid = srsp_count != '0;
  assign srsp_head = srsp_queue[srsp_read_ptr];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      srsp_read_ptr <= 1'b0;
      srsp_write_ptr <= 1'b0;
      srsp_count <= '0;
    end else begin
      if (srsp_push) srsp_write_ptr <= !srsp_write_ptr;
      if (srsp_pop) srsp_read_ptr <= !srsp_read_ptr;
      srsp_count <= srsp_count + 2'(srsp_push) - 2'(srsp_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (srsp_push) srsp_queue[srsp_write_ptr] <= srsp;
  end

endmodule
