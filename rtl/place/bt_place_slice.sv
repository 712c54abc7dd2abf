// One per-core slice of the predictor: entry RAMs, training pipeline and the debug copy.
module bt_place_slice
  import bt_pkg::*;
  import bt_place_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // events from the crossbar
    input  logic         event_valid,
    output logic         event_ready,
    input  place_event_t event_data,

    // configuration
    input energy_table_t                     energy_table,
    input logic          [      COUNT_W-1:0] window_last,
    input logic          [              7:0] inc_ro,
    input logic          [              7:0] inc_wo,
    input logic          [              7:0] inc_rw,
    input logic          [SLICE_INDEX_W-1:0] debug_index,

    // decision updates
    output logic                                update_push,
    output logic            [SLICE_INDEX_W-1:0] update_index,
    output place_decision_t                     update_decision,
    input  logic                                update_full,

    output entry_t debug_entry
);

  localparam int WindowSources = 5;
  localparam int WeightSources = HISTORY_DEPTH + 1;

  // STAGE RECORDS
  // Stages are issue, read, accumulate, test, weigh and write. The window fields are
  // final after accumulate and the weights after weigh, and each group is forwarded into its
  // own stage from the younger stages and from the history of recent writes.
  typedef struct packed {
    logic         valid;
    slice_event_t event_data;
  } issue_stage_t;

  typedef struct packed {
    logic         valid;
    slice_event_t event_data;
    logic         from_ram;
  } read_stage_t;

  typedef struct packed {
    logic                     valid;
    slice_event_t             event_data;
    logic                     from_ram;
    logic [WindowSources-1:0] window_select;
    entry_t                   ram_entry;
  } accumulate_stage_t;

  typedef struct packed {
    logic                     valid;
    logic [SLICE_INDEX_W-1:0] index;
    logic                     eviction;
    logic                     reused;
    window_t                  window;        // before the window clears
    logic                     window_end;
    window_class_e            window_class;
    weights_t                 ram_weights;
    logic                     from_ram;
  } test_stage_t;

  typedef struct packed {
    logic                     valid;
    logic [SLICE_INDEX_W-1:0] index;
    logic                     eviction;
    logic                     reused;
    window_t                  window;
    logic                     window_end;
    logic                     raise_mram;
    logic [7:0]               increment;
    logic [WeightSources-1:0] weight_select;
    weights_t                 ram_weights;
    logic                     from_ram;
  } weigh_stage_t;

  typedef struct packed {
    logic                     valid;
    logic [SLICE_INDEX_W-1:0] index;
    entry_t                   entry;
    logic                     changed;
    place_decision_t          decision;
  } write_stage_t;

  typedef struct packed {
    logic [SLICE_INDEX_W-1:0] index;
    entry_t                   entry;
  } history_t;

  issue_stage_t issue_q;
  read_stage_t read_q;
  accumulate_stage_t accumulate_q;
  test_stage_t test_q;
  weigh_stage_t weigh_q;
  write_stage_t write_q;
  logic [HISTORY_DEPTH-1:0] history_valid_q;
  history_t [HISTORY_DEPTH-1:0] history_q;

  // INITIALIZATION WALK
  logic init_q;
  logic [RAM_INDEX_W-1:0] init_index_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_q <= 1'b1;
      init_index_q <= '0;
    end else if (init_q) begin
      init_index_q <= init_index_q + 1'b1;
      if (init_index_q == '1) init_q <= 1'b0;
    end
  end

  // PIPELINE CONTROL
  // The whole pipeline holds while the write stage has a decision change and the update queue
  // is full. Every RAM access waits with it, so a read's data stays on the RAM output.
  logic advance;
  logic issue_hit;
  logic issue_go;
  logic issue_ram_read;
  logic debug_pending_q;
  logic [1:0] ram_write;
  logic [1:0] ram_read;
  logic [1:0] debug_read;

  assign advance = !(write_q.valid && write_q.changed && update_full);

  function automatic logic same_entry(input logic valid, input logic [SLICE_INDEX_W-1:0] index,
                                      input logic [SLICE_INDEX_W-1:0] other);
    return valid && index == other;
  endfunction

  // An event whose entry is still in the pipeline takes every field from the pipeline and the
  // history, so it does not read the RAM.
  always_comb begin
    logic [4:0] match;
    match[0] = same_entry(read_q.valid, read_q.event_data.index, issue_q.event_data.index);
    match[1] =
        same_entry(accumulate_q.valid, accumulate_q.event_data.index, issue_q.event_data.index);
    match[2] = same_entry(test_q.valid, test_q.index, issue_q.event_data.index);
    match[3] = same_entry(weigh_q.valid, weigh_q.index, issue_q.event_data.index);
    match[4] = same_entry(write_q.valid, write_q.index, issue_q.event_data.index);
    issue_hit = |match;
  end

  // Writes own the port, and a read that meets a write to its RAM waits a cycle. A pending
  // debug read holds the issue stage so that the port frees within the pipeline length.
  assign issue_go = issue_q.valid && advance && !init_q && !debug_pending_q
      && (issue_hit || !ram_write[issue_q.event_data.index[0]]);
  assign issue_ram_read = issue_go && !issue_hit;
  assign event_ready = !init_q && (!issue_q.valid || issue_go);

  // ISSUE
  slice_event_t incoming;

  always_comb begin
    logic [1:0] reuse;
    reuse = (event_data.reuse == REUSE_SHORT || event_data.reuse == REUSE_MEDIUM) ?
        event_data.reuse : REUSE_LONG;
    incoming.index = event_data.sig_index[SLICE_INDEX_W-1:0];
    incoming.eviction = event_data.eviction;
    incoming.is_write = event_data.is_write;
    incoming.reused = event_data.reused;
    incoming.energy = energy_table[event_data.is_write][reuse];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_q.valid <= 1'b0;
    end else if (event_valid && event_ready) begin
      issue_q.valid <= 1'b1;
    end else if (issue_go) begin
      issue_q.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (event_valid && event_ready) issue_q.event_data <= incoming;
  end

  // ENTRY RAMS
  logic [1:0] ram_enable;
  logic [1:0][RAM_INDEX_W-1:0] ram_address;
  entry_t [1:0] ram_read_data;
  logic [SLICE_INDEX_W-1:0] debug_index_q;

  for (genvar ram = 0; ram < 2; ram++) begin : g_ram
    assign ram_write[ram] = advance && write_q.valid && write_q.index[0] == 1'(ram);
    assign ram_read[ram] = issue_ram_read && issue_q.event_data.index[0] == 1'(ram);
    assign debug_read[ram] = debug_pending_q && !init_q && advance && !ram_write[ram]
        && debug_index_q[0] == 1'(ram);
    assign ram_enable[ram] = init_q || ram_write[ram] || ram_read[ram] || debug_read[ram];

    always_comb begin
      if (init_q) ram_address[ram] = init_index_q;
      else if (ram_write[ram]) ram_address[ram] = write_q.index[SLICE_INDEX_W-1:1];
      else if (ram_read[ram]) ram_address[ram] = issue_q.event_data.index[SLICE_INDEX_W-1:1];
      else ram_address[ram] = debug_index_q[SLICE_INDEX_W-1:1];
    end

    bt_ram_sp #(
        .DEPTH(RAM_ENTRIES),
        .WIDTH($bits(entry_t))
    ) u_entries (
        .clk    (clk),
        .en_i   (ram_enable[ram]),
        .we_i   (init_q || ram_write[ram]),
        .addr_i (ram_address[ram]),
        .wdata_i(init_q ? '0 : write_q.entry),
        .rdata_o(ram_read_data[ram])
    );
  end

  // READ
  // Window forwarding is chosen here, one stage early, from the stages that will hold the
  // newest copies of the entry when this event accumulates.
  logic [WindowSources-1:0] window_match;
  logic [WindowSources-1:0] window_select;

  always_comb begin
    window_match[0] =
        same_entry(accumulate_q.valid, accumulate_q.event_data.index, read_q.event_data.index);
    window_match[1] = same_entry(test_q.valid, test_q.index, read_q.event_data.index);
    window_match[2] = same_entry(weigh_q.valid, weigh_q.index, read_q.event_data.index);
    window_match[3] = same_entry(write_q.valid, write_q.index, read_q.event_data.index);
    window_match[4] = same_entry(history_valid_q[0], history_q[0].index, read_q.event_data.index);
    window_select = '0;
    for (int source = 0; source < WindowSources; source++) begin
      if (window_match[source] && window_select == '0) window_select[source] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q.valid <= 1'b0;
    end else if (advance) begin
      read_q.valid <= issue_go;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      read_q.event_data <= issue_q.event_data;
      read_q.from_ram   <= issue_ram_read;
    end
  end

  // ACCUMULATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accumulate_q.valid <= 1'b0;
    end else if (advance) begin
      accumulate_q.valid <= read_q.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      accumulate_q.event_data <= read_q.event_data;
      accumulate_q.from_ram <= read_q.from_ram;
      accumulate_q.window_select <= window_select;
      accumulate_q.ram_entry <= ram_read_data[read_q.event_data.index[0]];
    end
  end

  window_t test_window_stored;
  window_t window_old;
  window_t window_new;
  logic window_end;
  window_class_e window_class;

  assign test_window_stored = test_q.window_end ? '0 : test_q.window;

  always_comb begin
    window_t [WindowSources-1:0] sources;
    sources[0] = test_window_stored;
    sources[1] = weigh_q.window;
    sources[2] = write_q.entry.window;
    sources[3] = history_q[0].entry.window;
    sources[4] = history_q[1].entry.window;
    window_old = (accumulate_q.window_select == '0) ? accumulate_q.ram_entry.window : '0;
    for (int source = 0; source < WindowSources; source++) begin
      if (accumulate_q.window_select[source]) window_old |= sources[source];
    end
  end

  always_comb begin
    window_new = window_old;
    window_end = 1'b0;
    if (!accumulate_q.event_data.eviction) begin
      window_new.access_count = window_old.access_count + 1'b1;
      window_new.write_count = window_old.write_count + COUNT_W'(accumulate_q.event_data.is_write);
      window_new.sram_sum = add_saturate(window_old.sram_sum, accumulate_q.event_data.energy.sram);
      window_new.mram_sum = add_saturate(window_old.mram_sum, accumulate_q.event_data.energy.mram);
      window_end = window_old.access_count == window_last;
    end
    if (window_new.write_count == '0) window_class = CLASS_READ_ONLY;
    else if (window_new.write_count == window_new.access_count) window_class = CLASS_WRITE_ONLY;
    else window_class = CLASS_READ_WRITE;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      test_q.valid <= 1'b0;
    end else if (advance) begin
      test_q.valid <= accumulate_q.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      test_q.index <= accumulate_q.event_data.index;
      test_q.eviction <= accumulate_q.event_data.eviction;
      test_q.reused <= accumulate_q.event_data.reused;
      test_q.window <= window_new;
      test_q.window_end <= window_end;
      test_q.window_class <= window_class;
      test_q.ram_weights <= accumulate_q.ram_entry.weights;
      test_q.from_ram <= accumulate_q.from_ram;
    end
  end

  // TEST
  // The class test is one compare of S, its two shifts and M, which the adder tree takes as a
  // single carry chain of RATIO_W bits.
  logic raise_mram;
  logic [7:0] increment;
  logic [WeightSources-1:0] weight_match;
  logic [WeightSources-1:0] weight_select;

  always_comb begin
    logic signed [RATIO_W-1:0] sram_sum;
    logic signed [RATIO_W-1:0] mram_sum;
    logic signed [RATIO_W-1:0] shifted;
    logic signed [RATIO_W-1:0] margin;
    sram_sum = signed'(RATIO_W'(test_q.window.sram_sum));
    mram_sum = signed'(RATIO_W'(test_q.window.mram_sum));
    shifted = signed'(RATIO_W'(test_q.window.sram_sum >> 5) + RATIO_W'(test_q.window.sram_sum >> 6));
    case (test_q.window_class)
      CLASS_READ_ONLY: begin
        margin = sram_sum + shifted - mram_sum;
        increment = inc_ro;
      end
      CLASS_WRITE_ONLY: begin
        margin = sram_sum - shifted - mram_sum;
        increment = inc_wo;
      end
      CLASS_READ_WRITE: begin
        margin = sram_sum - mram_sum;
        increment = inc_rw;
      end
      default: begin
        margin = sram_sum - mram_sum;
        increment = inc_rw;
      end
    endcase
    raise_mram = margin > 0;
  end

  // Weight forwarding is chosen one stage early, like the window forwarding.
  always_comb begin
    weight_match[0] = same_entry(weigh_q.valid, weigh_q.index, test_q.index);
    weight_match[1] = same_entry(write_q.valid, write_q.index, test_q.index);
    for (int depth = 0; depth < HISTORY_DEPTH - 1; depth++) begin
      weight_match[depth+2] =
          same_entry(history_valid_q[depth], history_q[depth].index, test_q.index);
    end
    weight_select = '0;
    for (int source = 0; source < WeightSources; source++) begin
      if (weight_match[source] && weight_select == '0) weight_select[source] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      weigh_q.valid <= 1'b0;
    end else if (advance) begin
      weigh_q.valid <= test_q.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      weigh_q.index <= test_q.index;
      weigh_q.eviction <= test_q.eviction;
      weigh_q.reused <= test_q.reused;
      weigh_q.window <= test_window_stored;
      weigh_q.window_end <= test_q.window_end;
      weigh_q.raise_mram <= raise_mram;
      weigh_q.increment <= increment;
      weigh_q.weight_select <= weight_select;
      weigh_q.ram_weights <= test_q.ram_weights;
      weigh_q.from_ram <= test_q.from_ram;
    end
  end

  // WEIGH
  weights_t weights_old;
  weights_t weights_new;

  always_comb begin
    weights_t [WeightSources-1:0] sources;
    sources[0] = write_q.entry.weights;
    for (int depth = 0; depth < HISTORY_DEPTH; depth++) begin
      sources[depth+1] = history_q[depth].entry.weights;
    end
    weights_old = (weigh_q.weight_select == '0) ? weigh_q.ram_weights : '0;
    for (int source = 0; source < WeightSources; source++) begin
      if (weigh_q.weight_select[source]) weights_old |= sources[source];
    end
  end

  always_comb begin
    weights_new = weights_old;
    if (weigh_q.window_end) begin
      weights_new = raise_weight(weights_old, weigh_q.raise_mram, weigh_q.increment);
      weights_new.trained = 1'b1;
    end
    if (weigh_q.eviction && !weigh_q.reused && weights_old.dead != 2'd3) begin
      weights_new.dead = weights_old.dead + 1'b1;
    end
    if (weigh_q.eviction && weigh_q.reused && weights_old.dead != 2'd0) begin
      weights_new.dead = weights_old.dead - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q.valid <= 1'b0;
    end else if (advance) begin
      write_q.valid <= weigh_q.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      write_q.index <= weigh_q.index;
      write_q.entry.window <= weigh_q.window;
      write_q.entry.weights <= weights_new;
      write_q.decision <= decision_of(weights_new);
      write_q.changed <= decision_of(weights_new) != decision_of(weights_old);
    end
  end

  // WRITE
  assign update_push = advance && write_q.valid && write_q.changed;
  assign update_index = write_q.index;
  assign update_decision = write_q.decision;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history_valid_q <= '0;
    end else if (advance) begin
      history_valid_q <= {history_valid_q[HISTORY_DEPTH-2:0], write_q.valid};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      history_q[0].index <= write_q.index;
      history_q[0].entry <= write_q.entry;
      for (int depth = 1; depth < HISTORY_DEPTH; depth++) begin
        history_q[depth].index <= history_q[depth-1].index;
        history_q[depth].entry <= history_q[depth-1].entry;
      end
    end
  end

  // DEBUG COPY
  // The copy is refreshed from the RAM after every change of the index and follows every
  // write of its entry after that.
  logic debug_read_q;
  logic [SLICE_INDEX_W-1:0] debug_read_index_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      debug_index_q <= '0;
      debug_pending_q <= 1'b1;
      debug_read_q <= 1'b0;
      debug_read_index_q <= '0;
      debug_entry <= '0;
    end else begin
      debug_read_q <= |debug_read;
      debug_read_index_q <= debug_index_q;
      if (debug_index != debug_index_q) begin
        debug_index_q   <= debug_index;
        debug_pending_q <= 1'b1;
      end else if (|debug_read) begin
        debug_pending_q <= 1'b0;
      end
      if (ram_write[write_q.index[0]] && write_q.index == debug_index_q) begin
        debug_entry <= write_q.entry;
      end else if (debug_read_q && debug_read_index_q == debug_index_q) begin
        debug_entry <= ram_read_data[debug_read_index_q[0]];
      end
    end
  end

endmodule
