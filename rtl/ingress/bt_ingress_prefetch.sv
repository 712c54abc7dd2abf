// Stride prefetcher of one core: four PC-indexed streams, each with one waiting prefetch.
module bt_ingress_prefetch
  import bt_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   enable,       // CTRL.prefetch_en
    input  logic                   train_valid,  // a ReadShared was accepted at the port
    input  logic [LINE_ADDR_W-1:0] train_line,
    input  logic [       PC_W-1:0] train_pc,
    output logic                   offer_valid,
    output logic [     BANK_W-1:0] offer_bank,
    output logic [LINE_ADDR_W-1:0] offer_line,
    output logic [       PC_W-1:0] offer_pc,
    input  logic                   offer_taken,
    output logic                   issued,
    output logic                   dropped
);

  localparam int Streams = 4;
  localparam int StreamW = 2;
  localparam int StrideW = 7;  // -63 to 63 lines
  localparam int ConfidenceW = 2;
  localparam int PageLineW = 6;  // lines in a 4 KB page
  localparam int OffsetSumW = PageLineW + 3;  // page line plus twice the stride, signed

  typedef struct packed {
    logic [PC_W-1:0]        owner;
    logic [LINE_ADDR_W-1:0] last;
    logic [StrideW-1:0]     stride;
    logic [ConfidenceW-1:0] confidence;
  } stream_t;

  function automatic logic [StreamW-1:0] stream_of(input logic [PC_W-1:0] pc);
    logic [StreamW-1:0] fold;
    fold = '0;
    for (int i = 0; i < PC_W; i += StreamW) fold ^= pc[i+:StreamW];
    return fold;
  endfunction

  stream_t [    Streams-1:0] stream_q;
  logic    [    Streams-1:0] stream_valid_q;

  // TRIGGER
  logic                      trigger_valid_q;
  logic    [LINE_ADDR_W-1:0] trigger_line_q;
  logic    [       PC_W-1:0] trigger_pc_q;
  logic    [    StreamW-1:0] trigger_stream_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trigger_valid_q <= 1'b0;
    end else begin
      trigger_valid_q <= enable && train_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (train_valid) begin
      trigger_line_q   <= train_line;
      trigger_pc_q     <= train_pc;
      trigger_stream_q <= stream_of(train_pc);
    end
  end

  // LINE DIFFERENCE
  // The update stage writes the owner on every trigger and the last line on every trigger but an
  // odd access, so a trigger right behind another on the same stream takes both from the update
  // stage unless that one keeps the last line. Stride and confidence are read only in the update
  // stage, after the earlier write has landed.
  logic                   update_valid_q;
  logic [    StreamW-1:0] update_stream_q;
  logic [LINE_ADDR_W-1:0] update_line_q;
  logic [       PC_W-1:0] update_pc_q;
  logic                   update_owned_q;
  logic                   update_zero_q;
  logic                   update_in_range_q;
  logic [    StrideW-1:0] update_delta_q;

  logic                   forward;
  logic                   keep_last;  // the update stage keeps its stream's last line
  logic                   owner_valid;
  logic [       PC_W-1:0] owner_pc;
  logic [LINE_ADDR_W-1:0] owner_last;
  logic [LINE_ADDR_W-1:0] difference;
  logic                   in_range;

  assign forward = update_valid_q && update_stream_q == trigger_stream_q;
  assign owner_valid = forward || stream_valid_q[trigger_stream_q];
  assign owner_pc = forward ? update_pc_q : stream_q[trigger_stream_q].owner;
  assign owner_last = forward && !keep_last ? update_line_q : stream_q[trigger_stream_q].last;
  assign difference = trigger_line_q - owner_last;

  // -63 to 63: the bits above the stride all copy its sign, and -64 is left out
  assign in_range = (difference[LINE_ADDR_W-1:StrideW-1] == '0) ||
      (&difference[LINE_ADDR_W-1:StrideW-1] && difference[StrideW-2:0] != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_valid_q <= 1'b0;
    end else begin
      update_valid_q <= enable && trigger_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (trigger_valid_q) begin
      update_stream_q   <= trigger_stream_q;
      update_line_q     <= trigger_line_q;
      update_pc_q       <= trigger_pc_q;
      update_owned_q    <= owner_valid && owner_pc == trigger_pc_q;
      update_zero_q     <= difference == '0;
      update_in_range_q <= in_range;
      update_delta_q    <= difference[StrideW-1:0];
    end
  end

  // STREAM UPDATE
  stream_t                       current;
  stream_t                       next;
  logic                          match;
  logic signed [ OffsetSumW-1:0] offset_sum;
  logic                          in_page;
  logic        [LINE_ADDR_W-1:0] target_line;
  logic                          candidate;

  assign current = stream_q[update_stream_q];
  assign match = update_in_range_q && !update_zero_q && update_delta_q == current.stride;
  assign keep_last = update_owned_q && !update_zero_q && !match && current.confidence[1];

  always_comb begin
    next = current;
    next.last = update_line_q;
    if (!update_owned_q) begin
      next.owner = update_pc_q;
      next.stride = '0;
      next.confidence = '0;
    end else if (update_zero_q) begin
      next = current;
    end else if (match) begin
      next.confidence = (&current.confidence) ? current.confidence : current.confidence + 1'b1;
    end else if (keep_last) begin
      next.last = current.last;
      next.confidence = current.confidence - 1'b1;
    end else if (update_in_range_q) begin
      next.stride = update_delta_q;
      next.confidence = ConfidenceW'(1);
    end else begin
      next.stride = '0;
      next.confidence = '0;
    end
  end

  // The target is two strides ahead and stays in the trigger's 4 KB page, so only the line
  // within the page is added.
  assign offset_sum = $signed(
      {3'b000, update_line_q[PageLineW-1:0]}
  ) + $signed(
      {{(OffsetSumW - StrideW - 1) {update_delta_q[StrideW-1]}}, update_delta_q, 1'b0}
  );
  assign in_page = offset_sum[OffsetSumW-1:PageLineW] == '0;
  assign target_line = {update_line_q[LINE_ADDR_W-1:PageLineW], offset_sum[PageLineW-1:0]};
  assign candidate = enable && update_valid_q && update_owned_q && match &&
      current.confidence != '0 && in_page;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_valid_q <= '0;
    end else if (!enable) begin
      stream_valid_q <= '0;
    end else if (update_valid_q) begin
      stream_valid_q[update_stream_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (update_valid_q) begin
      stream_q[update_stream_q] <= next;
    end
  end

  // WAITING PREFETCHES
  // Every stream keeps its newest prefetch until the bank takes it. A core offers one per cycle
  // and takes its waiting streams in turn, so an offer that a busy bank refuses does not stop the
  // others.
  typedef struct packed {
    logic [BANK_W-1:0]      bank;
    logic [LINE_ADDR_W-1:0] line;
    logic [PC_W-1:0]        pc;
  } prefetch_t;

  logic      [Streams-1:0] waiting_q;
  prefetch_t [Streams-1:0] prefetch_q;
  logic      [StreamW-1:0] turn_q;  // first stream to look at
  logic                    offer_any;
  logic      [StreamW-1:0] offer_stream;
  logic                    displaced;
  logic                    issued_q;
  logic                    dropped_q;

  always_comb begin
    offer_any = 1'b0;
    offer_stream = turn_q;
    for (int step = Streams - 1; step >= 0; step--) begin
      logic [StreamW-1:0] stream;
      stream = turn_q + StreamW'(step);
      if (waiting_q[stream]) begin
        offer_any = 1'b1;
        offer_stream = stream;
      end
    end
  end

  assign displaced = candidate && waiting_q[update_stream_q] &&
      !(offer_taken && offer_stream == update_stream_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= '0;
      turn_q    <= '0;
      issued_q  <= 1'b0;
      dropped_q <= 1'b0;
    end else begin
      issued_q  <= offer_any && offer_taken;
      dropped_q <= displaced;
      if (!enable) begin
        waiting_q <= '0;
        turn_q    <= '0;
      end else begin
        if (offer_any) turn_q <= offer_stream + 1'b1;
        if (offer_taken) waiting_q[offer_stream] <= 1'b0;
        if (candidate) waiting_q[update_stream_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (candidate) begin
      prefetch_q[update_stream_q].bank <= bank_of({target_line, OFFSET_W'(0)});
      prefetch_q[update_stream_q].line <= target_line;
      prefetch_q[update_stream_q].pc   <= update_pc_q;
    end
  end

  assign offer_valid = offer_any;
  assign offer_bank = prefetch_q[offer_stream].bank;
  assign offer_line = prefetch_q[offer_stream].line;
  assign offer_pc = prefetch_q[offer_stream].pc;
  assign issued = issued_q;
  assign dropped = dropped_q;

endmodule
