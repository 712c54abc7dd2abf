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
  localparam int ROWS = NUM_CORES * INPUT_QUEUE_DEPTH;

  if (INPUT_QUEUE_DEPTH < 4 || (1 << PTR_W) != INPUT_QUEUE_DEPTH) begin : g_depth_error
    $error("bt_bank_inq: INPUT_QUEUE_DEPTH must be a power of two and at least 4");
  end

  // REQUEST QUEUES
  // The two oldest requests of a core are held in its head and next registers, later ones in
  // the core's ring of RAM rows. An arriving request goes straight to P0 when its queue is
  // empty, to save the queue cycle. A ring holds at most INPUT_QUEUE_DEPTH - 2 requests, so
  // the row read and the row written in one cycle always differ.
  bank_req_t [NUM_CORES-1:0] head_q;
  bank_req_t [NUM_CORES-1:0] next_q;
  bank_req_t [NUM_CORES-1:0] next_req;
  bank_req_t ram_data;
  logic [NUM_CORES-1:0] next_on_port;  // next request is on the RAM read port
  logic [NUM_CORES-1:0][PTR_W-1:0] read_ptr;
  logic [NUM_CORES-1:0][PTR_W-1:0] write_ptr;
  logic [NUM_CORES-1:0][COUNT_W-1:0] count;
  logic [NUM_CORES-1:0] arrive;
  logic [NUM_CORES-1:0] store;
  logic [NUM_CORES-1:0] leave;
  logic [NUM_CORES-1:0] refill;
  logic [NUM_CORES-1:0] spill;
  logic [NUM_CORES-1:0] head_load;
  logic [NUM_CORES-1:0] next_load;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      arrive[c] = req_valid && bank_ready && (req.core == CORE_W'(c));
      head_valid[c] = (count[c] != '0) || arrive[c];
      head[c] = (count[c] != '0) ? head_q[c] : req;
      next_req[c] = next_on_port[c] ? ram_data : next_q[c];
      store[c] = arrive[c] && !(pop[c] && count[c] == '0);
      leave[c] = pop[c] && count[c] != '0;
      refill[c] = leave[c] && count[c] > COUNT_W'(2);
      spill[c] = arrive[c] && (count[c] > COUNT_W'(2) || (count[c] == COUNT_W'(2) && !pop[c]));
      head_load[c] = (count[c] == '0) ? arrive[c] : pop[c];
      next_load[c] = (next_on_port[c] && !pop[c]) ||
          (arrive[c] && (count[c] == COUNT_W'(1) || (count[c] == COUNT_W'(2) && pop[c])));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr <= '0;
      write_ptr <= '0;
      count <= '0;
      next_on_port <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (spill[c]) write_ptr[c] <= write_ptr[c] + PTR_W'(1);
        if (refill[c]) read_ptr[c] <= read_ptr[c] + PTR_W'(1);
        count[c] <= count[c] + COUNT_W'(store[c]) - COUNT_W'(leave[c]);
        next_on_port[c] <= refill[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (head_load[c]) head_q[c] <= (count[c] > COUNT_W'(1)) ? next_req[c] : req;
      if (next_load[c]) next_q[c] <= (next_on_port[c] && !pop[c]) ? ram_data : req;
    end
  end

  // QUEUE RAM
  // A request that may land in the ring is written at the write pointer whether or not the
  // head leaves in the same cycle, so the late pop reaches only the pointer. At most one head
  // leaves per cycle, so one read port serves every core.
  logic ram_write;
  logic [$clog2(ROWS)-1:0] ram_write_row;
  logic ram_read;
  logic [$clog2(ROWS)-1:0] ram_read_row;

  always_comb begin
    ram_write = 1'b0;
    ram_read = 1'b0;
    ram_read_row = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      ram_write = ram_write || (arrive[c] && count[c] >= COUNT_W'(2));
      ram_read  = ram_read || refill[c];
      if (pop[c]) ram_read_row = {CORE_W'(c), read_ptr[c]};
    end
    ram_write_row = {req.core, write_ptr[req.core]};
  end

  bt_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH($bits(bank_req_t))
  ) u_ram (
      .clk      (clk),
      .rd_en_i  (ram_read),
      .rd_addr_i(ram_read_row),
      .rd_data_o(ram_data),
      .wr_en_i  (ram_write),
      .wr_addr_i(ram_write_row),
      .wr_data_i(req)
  );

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
