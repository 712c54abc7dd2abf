// Replay buffer: requests that wait for a blocker, woken by the blocker's release.
module bt_bank_replay
  import bt_pkg::*;
  import bt_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // P0 selection
    output logic                     pick_valid,
    output logic      [REPLAY_W-1:0] pick_index,
    output bank_req_t                pick_req,
    input  logic                     pick_take,

    // P4 results
    input logic                     insert_valid,  // new request waits
    input logic                     update_valid,  // replayed request waits again
    input logic                     free_valid,    // replayed request committed
    input logic      [REPLAY_W-1:0] update_index,
    input bank_req_t                insert_req,
    input blocker_t                 blocker,
    input logic                     awake,

    // releases
    input release_t                   releases,
    input logic     [WRITE_SEQ_W-1:0] write_done_count,

    // lookups
    output logic [REPLAY_ENTRIES-1:0]                     entry_valid,
    output logic [REPLAY_ENTRIES-1:0][   LINE_ADDR_W-1:0] entry_line,
    output logic [REPLAY_ENTRIES-1:0][REPLAY_ENTRIES-1:0] older,
    output logic [        REPLAY_W:0]                     free_count,
    output logic [REPLAY_ENTRIES-1:0]                     step_wait,  // behind a power step
    output logic                                          free_event_valid,
    output logic [      REPLAY_W-1:0]                     free_event_index
);

  bank_req_t [REPLAY_ENTRIES-1:0] request;
  blocker_t [REPLAY_ENTRIES-1:0] wait_on;
  logic [REPLAY_ENTRIES-1:0] entry_awake;
  logic [REPLAY_ENTRIES-1:0] inflight;
  logic [REPLAY_W-1:0] insert_index;
  logic insert_found;

  // FREE ENTRY
  always_comb begin
    insert_index = '0;
    insert_found = 1'b0;
    free_count   = '0;
    for (int i = REPLAY_ENTRIES - 1; i >= 0; i--) begin
      if (!entry_valid[i]) begin
        insert_index = REPLAY_W'(i);
        insert_found = 1'b1;
      end
    end
    for (int i = 0; i < REPLAY_ENTRIES; i++) free_count += (REPLAY_W + 1)'(!entry_valid[i]);
  end

  // PICK
  // The oldest awake entry replays first.
  always_comb begin
    pick_valid = 1'b0;
    pick_index = '0;
    for (int i = 0; i < REPLAY_ENTRIES; i++) begin
      logic candidate;
      logic oldest;
      candidate = entry_valid[i] && entry_awake[i] && !inflight[i];
      oldest = 1'b1;
      for (int j = 0; j < REPLAY_ENTRIES; j++) begin
        if (j != i && entry_valid[j] && entry_awake[j] && !inflight[j] && older[j][i]) begin
          oldest = 1'b0;
        end
      end
      if (candidate && oldest) begin
        pick_valid = 1'b1;
        pick_index = REPLAY_W'(i);
      end
    end
    pick_req = request[pick_index];
  end

  always_comb begin
    for (int i = 0; i < REPLAY_ENTRIES; i++) begin
      entry_line[i] = request[i].addr[ADDR_W-1:OFFSET_W];
      step_wait[i]  = entry_valid[i] && !entry_awake[i] && wait_on[i].kind == BLOCK_STEP;
    end
  end

  assign free_event_valid = free_valid;
  assign free_event_index = update_index;

  // STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
      entry_awake <= '0;
      inflight <= '0;
      older <= '0;
    end else begin
      for (int i = 0; i < REPLAY_ENTRIES; i++) begin
        if (entry_valid[i] && !entry_awake[i]) begin
          if (released(
                  wait_on[i], releases
              ) || (wait_on[i].kind == BLOCK_WRITE && write_done(
                  wait_on[i].id, write_done_count
              ))) begin
            entry_awake[i] <= 1'b1;
          end
        end
      end

      if (pick_take) inflight[pick_index] <= 1'b1;

      if (update_valid) begin
        inflight[update_index] <= 1'b0;
        entry_awake[update_index] <= awake || released(blocker, releases);
      end

      if (free_valid) begin
        entry_valid[update_index] <= 1'b0;
        inflight[update_index] <= 1'b0;
        for (int j = 0; j < REPLAY_ENTRIES; j++) older[j][update_index] <= 1'b0;
      end

      if (insert_valid && insert_found) begin
        entry_valid[insert_index] <= 1'b1;
        entry_awake[insert_index] <= awake || released(blocker, releases);
        inflight[insert_index] <= 1'b0;
        for (int j = 0; j < REPLAY_ENTRIES; j++) begin
          older[j][insert_index] <= entry_valid[j] && !(free_valid && update_index == REPLAY_W'(j));
          older[insert_index][j] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (update_valid) wait_on[update_index] <= blocker;
    if (insert_valid && insert_found) begin
      request[insert_index] <= insert_req;
      wait_on[insert_index] <= blocker;
    end
  end

endmodule
