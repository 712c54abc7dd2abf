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
    output logic [REPLAY_ENTRIES-1:0]                     step_wait,         // behind a power step
    output logic                                          free_event_valid,
    output logic [      REPLAY_W-1:0]                     free_event_index
);

  blocker_t [REPLAY_ENTRIES-1:0] wait_on;
  logic [REPLAY_ENTRIES-1:0][LINE_ADDR_W-1:0] line_q;
  logic [REPLAY_ENTRIES-1:0] entry_awake;
  logic [REPLAY_ENTRIES-1:0] inflight;
  logic [REPLAY_W-1:0] insert_index;
  logic insert_found;
  logic insert;

  assign insert = insert_valid && insert_found;

  // The oldest awake entry replays first.
  function automatic logic [REPLAY_W:0] oldest_ready(
      input logic [REPLAY_ENTRIES-1:0] ready,
      input logic [REPLAY_ENTRIES-1:0][REPLAY_ENTRIES-1:0] age);
    logic [REPLAY_W:0] found;
    found = '0;
    for (int i = 0; i < REPLAY_ENTRIES; i++) begin
      logic oldest;
      oldest = 1'b1;
      for (int j = 0; j < REPLAY_ENTRIES; j++) begin
        if (j != i && ready[j] && age[j][i]) oldest = 1'b0;
      end
      if (ready[i] && oldest) found = {1'b1, REPLAY_W'(i)};
    end
    return found;
  endfunction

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

  // NEXT STATE
  logic result_awake;
  logic [REPLAY_ENTRIES-1:0] stays;
  logic [REPLAY_ENTRIES-1:0] stay_awake;
  logic [REPLAY_ENTRIES-1:0] stay_inflight;
  logic [REPLAY_ENTRIES-1:0] valid_next;
  logic [REPLAY_ENTRIES-1:0] awake_next;
  logic [REPLAY_ENTRIES-1:0] inflight_next;
  logic [REPLAY_ENTRIES-1:0][REPLAY_ENTRIES-1:0] older_next;

  assign result_awake = awake || released(blocker, releases);

  always_comb begin
    stays = entry_valid;
    stay_awake = entry_awake;
    stay_inflight = inflight;

    for (int i = 0; i < REPLAY_ENTRIES; i++) begin
      if (entry_valid[i] && !entry_awake[i]) begin
        if (released(
                wait_on[i], releases
            ) || (wait_on[i].kind == BLOCK_WRITE && write_done(
                wait_on[i].id, write_done_count
            ))) begin
          stay_awake[i] = 1'b1;
        end
      end
    end

    if (pick_take) stay_inflight[pick_index] = 1'b1;

    if (update_valid) begin
      stay_inflight[update_index] = 1'b0;
      stay_awake[update_index] = result_awake;
    end

    if (free_valid) begin
      stays[update_index] = 1'b0;
      stay_inflight[update_index] = 1'b0;
    end
  end

  always_comb begin
    valid_next = stays;
    awake_next = stay_awake;
    inflight_next = stay_inflight;
    older_next = older;

    if (free_valid) begin
      for (int j = 0; j < REPLAY_ENTRIES; j++) older_next[j][update_index] = 1'b0;
    end

    if (insert) begin
      valid_next[insert_index] = 1'b1;
      awake_next[insert_index] = result_awake;
      inflight_next[insert_index] = 1'b0;
      for (int j = 0; j < REPLAY_ENTRIES; j++) begin
        older_next[j][insert_index] = stays[j];
        older_next[insert_index][j] = 1'b0;
      end
    end
  end

  // STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
      entry_awake <= '0;
      inflight <= '0;
      older <= '0;
    end else begin
      entry_valid <= valid_next;
      entry_awake <= awake_next;
      inflight <= inflight_next;
      older <= older_next;
    end
  end

  always_ff @(posedge clk) begin
    if (update_valid) wait_on[update_index] <= blocker;
    if (insert) begin
      wait_on[insert_index] <= blocker;
      line_q[insert_index]  <= insert_req.addr[ADDR_W-1:OFFSET_W];
    end
  end

  // PICK
  assign {pick_valid, pick_index} = oldest_ready(entry_valid & entry_awake & ~inflight, older);

  always_comb begin
    for (int i = 0; i < REPLAY_ENTRIES; i++) begin
      step_wait[i] = entry_valid[i] && !entry_awake[i] && wait_on[i].kind == BLOCK_STEP;
    end
  end

  assign entry_line = line_q;
  assign free_event_valid = free_valid;
  assign free_event_index = update_index;

  // REQUEST RAM
  // The RAM reads the row of the next cycle's pick. An inserted entry is younger than every
  // entry that stays, so it is picked next only when none of those is ready, and it then comes
  // from the bypass register. The order among the staying entries does not change, so their
  // pick uses the registered matrix.
  logic [REPLAY_ENTRIES-1:0] stay_ready;
  // The age order is total, so the OR of the ready entries equals the found bit of their pick
  // and drives the read enable instead.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [REPLAY_W:0] read_pick;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [REPLAY_W-1:0] read_row;
  logic ram_read;
  logic bypass;
  logic bypass_q;
  bank_req_t bypass_req_q;
  bank_req_t ram_req;

  assign stay_ready = stays & stay_awake & ~stay_inflight;
  assign read_pick = oldest_ready(stay_ready, older);
  assign read_row = read_pick[REPLAY_W-1:0];
  assign ram_read = |stay_ready;
  assign bypass = insert && result_awake && !ram_read;

  // Read only in the cycle after a bypass, so it loads on every insert.
  always_ff @(posedge clk) begin
    bypass_q <= bypass;
    if (insert) bypass_req_q <= insert_req;
  end

  bt_ram_1r1w #(
      .DEPTH(REPLAY_ENTRIES),
      .WIDTH($bits(bank_req_t))
  ) u_request (
      .clk      (clk),
      .rd_en_i  (ram_read),
      .rd_addr_i(read_row),
      .rd_data_o(ram_req),
      .wr_en_i  (insert),
      .wr_addr_i(insert_index),
      .wr_data_i(insert_req)
  );

  assign pick_req = bypass_q ? bypass_req_q : ram_req;

endmodule
