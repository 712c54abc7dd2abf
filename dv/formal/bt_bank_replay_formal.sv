// Pick order and grant bound of the replay buffer bt_bank_replay.
module bt_bank_replay_formal
  import bt_pkg::*;
  import bt_bank_pkg::*;
(
    input logic                       clk,
    input logic                       pick_take,
    input logic                       insert_valid,
    input logic                       update_valid,
    input logic                       free_valid,
    input logic     [   REPLAY_W-1:0] update_index,
    input blocker_t                   blocker,
    input logic                       awake,
    input release_t                   releases,
    input logic     [WRITE_SEQ_W-1:0] write_done_count,
    input logic     [   REPLAY_W-1:0] watched
);

  localparam int COUNT_W = REPLAY_W + 2;

  // RESET
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  // UNIT
  logic pick_valid;
  logic [REPLAY_W-1:0] pick_index;
  logic [REPLAY_ENTRIES-1:0] entry_valid;
  logic [REPLAY_ENTRIES-1:0][REPLAY_ENTRIES-1:0] older;
  logic [REPLAY_W:0] free_count;

  bt_bank_replay u_replay (
      .clk             (clk),
      .rst_n           (rst_n),
      .pick_valid      (pick_valid),
      .pick_index      (pick_index),
      .pick_req        (),
      .pick_take       (pick_take),
      .insert_valid    (insert_valid),
      .update_valid    (update_valid),
      .free_valid      (free_valid),
      .update_index    (update_index),
      .insert_req      ('0),
      .blocker         (blocker),
      .awake           (awake),
      .releases        (releases),
      .write_done_count(write_done_count),
      .entry_valid     (entry_valid),
      .entry_line      (),
      .older           (older),
      .free_count      (free_count),
      .free_event_valid(),
      .free_event_index()
  );

  // SHADOW STATE
  // Entries in flight are the ones P0 took and P4 has not yet answered.
  logic [REPLAY_ENTRIES-1:0] replaying_q;
  logic [COUNT_W-1:0] inserted_q;
  logic [COUNT_W-1:0] freed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replaying_q <= '0;
      inserted_q <= '0;
      freed_q <= '0;
    end else begin
      if (pick_take) replaying_q[pick_index] <= 1'b1;
      if (update_valid || free_valid) replaying_q[update_index] <= 1'b0;
      inserted_q <= inserted_q + COUNT_W'(insert_valid);
      freed_q <= freed_q + COUNT_W'(free_valid);
    end
  end

  // BANK CONTRACT
  // P0 takes a replay only when one is offered and reserves an entry for every core pass, and
  // P4 answers a replayed pass once, with an update or a free.
  a_take_offered :
  assume property (@(posedge clk) !pick_take || pick_valid);
  a_insert_room :
  assume property (@(posedge clk) !rst_n || !insert_valid || free_count != '0);
  a_one_result :
  assume property (@(posedge clk) 32'(insert_valid) + 32'(update_valid) + 32'(free_valid) <= 1);
  a_answer_replaying :
  assume property (@(posedge clk) !rst_n || !(update_valid || free_valid)
                   || replaying_q[update_index]);
  a_take_not_answered :
  assume property (@(posedge clk) !pick_take || !(update_valid || free_valid)
                   || pick_index != update_index);

  // WATCHED ENTRY
  logic [REPLAY_W-1:0] watched_q;
  logic [REPLAY_ENTRIES-1:0] ahead_q;  // entries older than the watched one last cycle
  logic watched_live_q;
  logic waiting;

  assign waiting = entry_valid[watched] && !replaying_q[watched] && u_replay.entry_awake[watched];

  always_ff @(posedge clk) begin
    watched_q <= watched;
    watched_live_q <= rst_n && entry_valid[watched] && !(free_valid && update_index == watched);
    for (int j = 0; j < REPLAY_ENTRIES; j++) ahead_q[j] <= older[j][watched];
  end

  a_watched_constant :
  assume property (@(posedge clk) !started || watched == watched_q);

  // PROPERTIES
  // Entries are counted in and out, and the age order is strict and total over the live
  // entries, so an awake entry is always offered and the oldest one goes first. An awake
  // entry is passed only by entries older than itself, and no entry joins those after it, so
  // it is offered after at most REPLAY_ENTRIES - 1 others leave or fall asleep.
  p_count :
  assert property (@(posedge clk) !rst_n
                   || COUNT_W'(REPLAY_ENTRIES) - COUNT_W'(free_count) == inserted_q - freed_q);
  p_replaying_live :
  assert property (@(posedge clk) !rst_n || (replaying_q & ~entry_valid) == '0);
  p_inflight :
  assert property (@(posedge clk) !rst_n || u_replay.inflight == replaying_q);

  for (genvar i = 0; i < REPLAY_ENTRIES; i++) begin : g_row
    p_irreflexive :
    assert property (@(posedge clk) !rst_n || !older[i][i]);
    p_live_only :
    assert property (@(posedge clk) !rst_n || (older[i] & ~entry_valid) == '0);
    for (genvar j = 0; j < REPLAY_ENTRIES; j++) begin : g_column
      if (i != j) begin : g_pair
        p_total :
        assert property (@(posedge clk) !rst_n || !entry_valid[i] || !entry_valid[j]
                         || older[i][j] != older[j][i]);
        p_transitive :
        assert property (@(posedge clk) !rst_n || !entry_valid[i] || !entry_valid[j] || !older[i][j]
                         || (older[j] & ~older[i]) == '0);
      end
    end
    p_ahead_shrinks :
    assert property (@(posedge clk) !rst_n || !watched_live_q || !older[i][watched] || ahead_q[i]);
  end

  p_offered :
  assert property (@(posedge clk) !rst_n || !waiting || pick_valid);
  p_pick_awake :
  assert property (@(posedge clk) !rst_n || !pick_valid || (entry_valid[pick_index]
                   && u_replay.entry_awake[pick_index] && !replaying_q[pick_index]));

  // REQUEST ROWS
  // The RAM read of a cycle must be the row that the next cycle picks, and a row written in
  // that cycle must come from the bypass register instead. The request data is left out of
  // the proof, which was too slow with it, and is compared in simulation by the checker.
  logic read_q;
  logic [REPLAY_W-1:0] read_row_q;
  logic insert_q;
  logic [REPLAY_W-1:0] insert_row_q;

  always_ff @(posedge clk) begin
    read_q <= u_replay.ram_read;
    read_row_q <= u_replay.read_row;
    insert_q <= u_replay.insert;
    insert_row_q <= u_replay.insert_index;
  end

  p_read_enable :
  assert property (@(posedge clk) !rst_n || u_replay.ram_read == u_replay.read_pick[REPLAY_W]);
  p_no_row_clash :
  assert property (@(posedge clk) !rst_n || !u_replay.ram_read || !u_replay.insert
                   || u_replay.read_row != u_replay.insert_index);
  p_read_row :
  assert property (@(posedge clk) !rst_n || !pick_valid || u_replay.bypass_q
                   || (read_q && read_row_q == pick_index));
  p_bypass_row :
  assert property (@(posedge clk) !rst_n || !pick_valid || !u_replay.bypass_q
                   || (insert_q && insert_row_q == pick_index));

  p_not_passed :
  assert property (@(posedge clk) !rst_n || !waiting || !pick_valid || pick_index == watched
                   || older[pick_index][watched]);

endmodule

// Register-file wrapper for the proof: a flip-flop array with a registered, read-first port.
module bt_ram_1r1w #(
    parameter int DEPTH = 8,
    parameter int WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     rd_en_i,
    input  logic [$clog2(DEPTH)-1:0] rd_addr_i,
    output logic [        WIDTH-1:0] rd_data_o,
    input  logic                     wr_en_i,
    input  logic [$clog2(DEPTH)-1:0] wr_addr_i,
    input  logic [        WIDTH-1:0] wr_data_i
);

  logic [DEPTH-1:0][WIDTH-1:0] mem;

  always_ff @(posedge clk) begin
    if (rd_en_i) rd_data_o <= mem[rd_addr_i];
    if (wr_en_i) mem[wr_addr_i] <= wr_data_i;
  end

endmodule
