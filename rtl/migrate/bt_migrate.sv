// Migration engine of one bank: two buffers that swap and demote lines through pipeline passes.
module bt_migrate
  import bt_pkg::*;
  import bt_migrate_pkg::*;
#(
    parameter  int SETS  = 1024,
    localparam int SET_W = $clog2(SETS),
    localparam int TAG_W = LINE_ADDR_W - 2 - SET_W
) (
    input logic                clk,
    input logic                rst_n,
          bt_migrate_if.engine mig_if
);

  localparam int BUFFERS = MIGRATE_BUFFERS;
  localparam int BUFFER_W = $clog2(BUFFERS);
  localparam int FREE_W = $clog2(BUFFERS + 1);

  if (BUFFERS != 2) begin : g_buffers_error
    $error("bt_migrate: the step pick assumes two buffers");
  end

  // BUFFERS
  phase_e     [ BUFFERS-1:0]                  phase_q;
  logic       [ BUFFERS-1:0]                  demote_q;
  logic       [ BUFFERS-1:0][      SET_W-1:0] set_q;
  logic       [ BUFFERS-1:0][     CORE_W-1:0] core_q;
  logic       [ BUFFERS-1:0][      WAY_W-1:0] mram_way_q;
  logic       [ BUFFERS-1:0][      WAY_W-1:0] sram_way_q;
  logic       [ BUFFERS-1:0][      TAG_W-1:0] hot_tag_q;
  logic       [ BUFFERS-1:0]                  cold_valid_q;
  logic       [ BUFFERS-1:0][      TAG_W-1:0] cold_tag_q;
  logic       [ BUFFERS-1:0][SIG_INDEX_W-1:0] cold_sig_q;
  way_state_t [ BUFFERS-1:0]                  cold_state_q;
  logic       [ BUFFERS-1:0][     LINE_W-1:0] hot_data_q;
  logic       [ BUFFERS-1:0][     LINE_W-1:0] cold_data_q;
  logic       [ BUFFERS-1:0]                  hot_present_q;
  logic       [ BUFFERS-1:0]                  cold_present_q;
  logic       [ BUFFERS-1:0]                  error_q;  // a line came back uncorrectable
  logic       [ BUFFERS-1:0][      GAP_W-1:0] gap_q;
  logic       [ BUFFERS-1:0][  BACKOFF_W-1:0] backoff_q;
  logic       [ BUFFERS-1:0]                  released_q;
  logic                                       migration_q;

  // STEP OFFER
  logic                                       offer_valid_q;
  logic       [BUFFER_W-1:0]                  offer_buffer_q;
  step_e                                      offer_kind_q;
  logic       [BUFFER_W-1:0]                  last_pick_q;

  // REQUEST
  logic       [ BUFFERS-1:0]                  busy;
  logic                                       free_found;
  logic       [BUFFER_W-1:0]                  free_index;
  logic                                       set_taken;
  logic                                       alloc;

  always_comb begin
    free_found = 1'b0;
    free_index = '0;
    set_taken  = 1'b0;
    for (int b = BUFFERS - 1; b >= 0; b--) begin
      busy[b] = phase_q[b] != PHASE_FREE;
      if (!busy[b]) begin
        free_found = 1'b1;
        free_index = BUFFER_W'(b);
      end
    end
    for (int b = 0; b < BUFFERS; b++) begin
      if (busy[b] && set_q[b] == mig_if.req_set) set_taken = 1'b1;
    end
  end

  // A swap asked for in the cycle the queue reaches the threshold is refused. A demotion was
  // decided in P3 against free_count and must be taken.
  assign mig_if.req_ready = free_found && !set_taken
      && (mig_if.req_demote || !mig_if.over_threshold);
  assign alloc = mig_if.req_valid && mig_if.req_ready;

  always_comb begin
    mig_if.free_count = '0;
    for (int b = 0; b < BUFFERS; b++) mig_if.free_count += FREE_W'(!busy[b]);
  end

  // STEP PICK
  // A commit is picked only below the threshold. Once offered, a step stays offered until taken.
  logic [BUFFERS-1:0] wants;
  logic [BUFFERS-1:0] offered;
  logic pick_valid;
  logic [BUFFER_W-1:0] pick;
  step_e pick_kind;
  logic step_take;

  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      offered[b] = offer_valid_q && offer_buffer_q == BUFFER_W'(b);
      wants[b] = !offered[b] && gap_q[b] == '0 && (phase_q[b] == PHASE_READ
          || phase_q[b] == PHASE_GIVE_UP
          || (phase_q[b] == PHASE_COMMIT && !mig_if.over_threshold));
    end
    pick_valid = !offer_valid_q && wants != '0;
    if (wants[0] && wants[1]) pick = ~last_pick_q;
    else pick = wants[1] ? BUFFER_W'(1) : BUFFER_W'(0);
    if (phase_q[pick] == PHASE_READ) pick_kind = STEP_READ;
    else if (phase_q[pick] == PHASE_GIVE_UP) pick_kind = STEP_GIVE_UP;
    else pick_kind = demote_q[pick] ? STEP_DEMOTE : STEP_SWAP;
  end

  assign step_take = offer_valid_q && mig_if.step_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_valid_q  <= 1'b0;
      offer_buffer_q <= '0;
      offer_kind_q   <= STEP_READ;
      last_pick_q    <= '0;
    end else if (step_take) begin
      offer_valid_q <= 1'b0;
    end else if (pick_valid) begin
      offer_valid_q  <= 1'b1;
      offer_buffer_q <= pick;
      offer_kind_q   <= pick_kind;
      last_pick_q    <= pick;
    end
  end

  // STEP FIELDS
  always_comb begin
    mig_if.step_valid = offer_valid_q;
    mig_if.step_kind = offer_kind_q;
    mig_if.step_buffer = offer_buffer_q;
    mig_if.step_set = set_q[offer_buffer_q];
    mig_if.step_core = core_q[offer_buffer_q];
    mig_if.step_mram_way = mram_way_q[offer_buffer_q];
    mig_if.step_sram_way = sram_way_q[offer_buffer_q];
    mig_if.step_hot_tag = hot_tag_q[offer_buffer_q];
    mig_if.step_cold_valid = cold_valid_q[offer_buffer_q];
    mig_if.step_cold_tag = cold_tag_q[offer_buffer_q];
    mig_if.step_cold_sig = cold_sig_q[offer_buffer_q];
    mig_if.step_cold_state = cold_state_q[offer_buffer_q];
    mig_if.step_data       = (offer_kind_q == STEP_SWAP) ? hot_data_q[offer_buffer_q]
                                                          : cold_data_q[offer_buffer_q];
  end

  // PHASES
  result_e done_result;
  logic [BUFFERS-1:0] done_here;

  assign done_result = result_e'(mig_if.done_result);

  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      done_here[b] = mig_if.done_valid && mig_if.done_buffer == BUFFER_W'(b);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < BUFFERS; b++) phase_q[b] <= PHASE_FREE;
      released_q  <= '0;
      migration_q <= 1'b0;
      gap_q       <= '0;
      backoff_q   <= '0;
    end else begin
      released_q  <= '0;
      migration_q <= 1'b0;
      for (int b = 0; b < BUFFERS; b++) begin
        if (gap_q[b] != '0) gap_q[b] <= gap_q[b] - GAP_W'(1);

        if (step_take && offer_buffer_q == BUFFER_W'(b)) begin
          if (phase_q[b] == PHASE_READ) phase_q[b] <= PHASE_READ_SENT;
          else if (phase_q[b] == PHASE_COMMIT) phase_q[b] <= PHASE_COMMIT_SENT;
          else if (phase_q[b] == PHASE_GIVE_UP) phase_q[b] <= PHASE_GIVE_UP_SENT;
        end

        case (phase_q[b])
          PHASE_FREE: begin
            if (alloc && free_index == BUFFER_W'(b)) begin
              phase_q[b]   <= mig_if.req_demote ? PHASE_COMMIT : PHASE_READ;
              gap_q[b]     <= '0;
              backoff_q[b] <= '0;
            end
          end

          PHASE_READ_SENT: begin
            if (done_here[b] && done_result == RESULT_DONE) begin
              phase_q[b] <= PHASE_DATA;
            end else if (done_here[b] && done_result == RESULT_RETRY) begin
              phase_q[b] <= PHASE_READ;
              gap_q[b]   <= GAP_W'(RETRY_GAP);
            end else if (done_here[b]) begin
              phase_q[b]    <= PHASE_FREE;
              released_q[b] <= 1'b1;
            end
          end

          // The MRAM line may come back in the read result's cycle or later.
          PHASE_DATA: begin
            if (hot_present_q[b] && error_q[b]) begin
              phase_q[b]    <= PHASE_FREE;
              released_q[b] <= 1'b1;
            end else if (hot_present_q[b]) begin
              phase_q[b]   <= PHASE_COMMIT;
              backoff_q[b] <= '0;
            end
          end

          // Waiting above the threshold ends a swap, whose lines are still in their ways, and
          // gives up a demotion, whose line is only here.
          PHASE_COMMIT: begin
            if (!offered[b] && mig_if.over_threshold) begin
              if (backoff_q[b] == BACKOFF_W'(BACKOFF_LIMIT - 1)) begin
                if (demote_q[b]) begin
                  phase_q[b] <= PHASE_GIVE_UP;
                end else begin
                  phase_q[b]    <= PHASE_FREE;
                  released_q[b] <= 1'b1;
                end
              end else begin
                backoff_q[b] <= backoff_q[b] + BACKOFF_W'(1);
              end
            end
          end

          PHASE_COMMIT_SENT: begin
            if (done_here[b] && done_result == RESULT_DONE) begin
              phase_q[b]    <= PHASE_FREE;
              released_q[b] <= 1'b1;
              migration_q   <= 1'b1;
            end else if (done_here[b] && done_result == RESULT_RETRY) begin
              phase_q[b] <= PHASE_COMMIT;
              gap_q[b]   <= GAP_W'(RETRY_GAP);
            end else if (done_here[b] && demote_q[b]) begin
              phase_q[b] <= PHASE_GIVE_UP;
            end else if (done_here[b]) begin
              phase_q[b]    <= PHASE_FREE;
              released_q[b] <= 1'b1;
            end
          end

          PHASE_GIVE_UP_SENT: begin
            if (done_here[b]) begin
              if (done_result == RESULT_DONE) begin
                phase_q[b]    <= PHASE_FREE;
                released_q[b] <= 1'b1;
              end else begin
                phase_q[b] <= PHASE_GIVE_UP;
                gap_q[b]   <= GAP_W'(RETRY_GAP);
              end
            end
          end

          PHASE_READ, PHASE_GIVE_UP: ;
          default: ;
        endcase
      end
    end
  end

  // LINES AND DATA
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hot_present_q  <= '0;
      cold_present_q <= '0;
      error_q        <= '0;
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        if (alloc && free_index == BUFFER_W'(b)) begin
          hot_present_q[b]  <= 1'b0;
          cold_present_q[b] <= mig_if.req_demote;
          error_q[b]        <= 1'b0;
        end
        if (done_here[b] && phase_q[b] == PHASE_READ_SENT && done_result == RESULT_DONE) begin
          cold_present_q[b] <= cold_valid_q[b];
          if (cold_valid_q[b] && mig_if.done_error) error_q[b] <= 1'b1;
        end
        if (mig_if.rsp_valid && mig_if.rsp_buffer == BUFFER_W'(b)) begin
          hot_present_q[b] <= 1'b1;
          if (mig_if.rsp_error) error_q[b] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BUFFERS; b++) begin
      if (alloc && free_index == BUFFER_W'(b)) begin
        demote_q[b]     <= mig_if.req_demote;
        set_q[b]        <= mig_if.req_set;
        core_q[b]       <= mig_if.req_core;
        mram_way_q[b]   <= mig_if.req_mram_way;
        sram_way_q[b]   <= mig_if.req_sram_way;
        hot_tag_q[b]    <= mig_if.req_hot_tag;
        cold_valid_q[b] <= mig_if.req_demote || mig_if.req_cold_valid;
        cold_tag_q[b]   <= mig_if.req_cold_tag;
        cold_sig_q[b]   <= mig_if.req_cold_sig;
        cold_state_q[b] <= mig_if.req_cold_state;
        if (mig_if.req_demote) cold_data_q[b] <= mig_if.req_cold_data;
      end
      if (done_here[b] && phase_q[b] == PHASE_READ_SENT && done_result == RESULT_DONE) begin
        cold_data_q[b] <= mig_if.done_data;
      end
      if (mig_if.rsp_valid && mig_if.rsp_buffer == BUFFER_W'(b)) begin
        hot_data_q[b] <= mig_if.rsp_data;
      end
    end
  end

  // LOOKUPS
  // A line whose buffer copy came back uncorrectable is never forwarded.
  logic [BUFFERS-1:0] hot_match;
  logic [BUFFERS-1:0] cold_match;

  always_comb begin
    mig_if.lookup_data_valid = 1'b0;
    mig_if.lookup_data       = '0;
    mig_if.lookup_sig        = '0;
    mig_if.busy_ways         = '0;
    mig_if.sram_named        = '0;
    for (int b = 0; b < BUFFERS; b++) begin
      mig_if.buffer_valid[b] = busy[b];
      mig_if.hot_valid[b]    = busy[b] && !demote_q[b];
      mig_if.hot_key[b]      = {hot_tag_q[b], set_q[b]};
      mig_if.cold_valid[b]   = busy[b] && cold_valid_q[b];
      mig_if.cold_key[b]     = {cold_tag_q[b], set_q[b]};

      hot_match[b]           = mig_if.hot_valid[b] && mig_if.hot_key[b] == mig_if.lookup_key;
      cold_match[b]          = mig_if.cold_valid[b] && mig_if.cold_key[b] == mig_if.lookup_key;
      mig_if.lookup_line[b]  = hot_match[b] || cold_match[b];
      mig_if.lookup_set[b]   = busy[b] && set_q[b] == mig_if.lookup_key[SET_W-1:0];
      if (hot_match[b] && hot_present_q[b] && !error_q[b]) begin
        mig_if.lookup_data_valid = 1'b1;
        mig_if.lookup_data = hot_data_q[b];
      end
      if (cold_match[b] && cold_present_q[b] && !error_q[b]) begin
        mig_if.lookup_data_valid = 1'b1;
        mig_if.lookup_data = cold_data_q[b];
      end
      if (cold_match[b] && demote_q[b]) mig_if.lookup_sig = cold_sig_q[b];

      if (mig_if.hot_valid[b] && set_q[b] == mig_if.busy_set) begin
        mig_if.busy_ways[mram_way_q[b]] = 1'b1;
        mig_if.busy_ways[sram_way_q[b]] = 1'b1;
      end
      if (mig_if.hot_valid[b]) begin
        mig_if.sram_named[sram_way_q[b][$clog2(SRAM_WAYS)-1:0]] = 1'b1;
      end
    end
  end

  assign mig_if.cold_data = cold_data_q;
  assign mig_if.released  = released_q;
  assign mig_if.migration = migration_q;
  assign mig_if.idle      = busy == '0;

endmodule
