// Age order and pick properties of the replay buffer.
`ifndef SYNTHESIS
module bt_bank_replay_checker
  import bt_pkg::*;
  import bt_bank_pkg::*;
(
    input logic                                               clk,
    input logic                                               rst_n,
    input logic      [REPLAY_ENTRIES-1:0]                     entry_valid,
    input logic      [REPLAY_ENTRIES-1:0]                     entry_awake,
    input logic      [REPLAY_ENTRIES-1:0]                     inflight,
    input logic      [REPLAY_ENTRIES-1:0][REPLAY_ENTRIES-1:0] older,
    input logic                                               pick_valid,
    input logic      [      REPLAY_W-1:0]                     pick_index,
    input logic                                               pick_take,
    input bank_req_t                                          pick_req,
    input logic                                               insert,
    input logic      [      REPLAY_W-1:0]                     insert_index,
    input bank_req_t                                          insert_req,
    input logic      [REPLAY_ENTRIES-1:0][   LINE_ADDR_W-1:0] entry_line,
    input logic                                               ram_read,
    input logic      [        REPLAY_W:0]                     read_pick
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [REPLAY_ENTRIES-1:0] ready;
  logic [REPLAY_ENTRIES-1:0] pick_elders;  // entries older than the offered one

  assign ready = entry_valid & entry_awake & ~inflight;

  always_comb begin
    for (int j = 0; j < REPLAY_ENTRIES; j++) pick_elders[j] = older[j][pick_index];
  end

  // AGE ORDER
  for (genvar i = 0; i < REPLAY_ENTRIES; i++) begin : g_row
    a_older_irreflexive :
    assert property (!older[i][i])
    else $error("replay: entry %0d is older than itself", i);

    a_older_live :
    assert property ((older[i] & ~entry_valid) == '0)
    else $error("replay: entry %0d is younger than a free entry", i);

    for (genvar j = 0; j < REPLAY_ENTRIES; j++) begin : g_column
      if (i != j) begin : g_pair
        a_older_total :
        assert property (entry_valid[i] && entry_valid[j] |-> older[i][j] != older[j][i])
        else $error("replay: entries %0d and %0d are not ordered", i, j);

        // An entry is older than i only if it was live when i was inserted. The first cycle
        // after a reset is left out, because its previous cycle is from before the reset.
        a_no_new_elder :
        assert property (older[j][i] && !$past(
            older[j][i]
        ) && $past(
            rst_n
        ) |-> !$past(
            entry_valid[i]
        ))
        else $error("replay: entry %0d became older than live entry %0d", j, i);
      end
    end
  end

  // PICK
  a_pick_ready :
  assert property (pick_valid |-> ready[pick_index])
  else $error("replay: offered entry %0d is not awake and waiting", pick_index);

  a_pick_oldest :
  assert property (pick_valid |-> (ready & pick_elders) == '0)
  else $error("replay: offered entry %0d has an older awake entry", pick_index);

  a_offered :
  assert property (ready != '0 |-> pick_valid)
  else $error("replay: awake entries but no replay offered");

  a_take_offered :
  assert property (pick_take |-> pick_valid)
  else $error("replay: replay taken while none was offered");

  // REQUESTS
  // A flip-flop copy of every inserted request, against the RAM read and its bypass.
  bank_req_t [REPLAY_ENTRIES-1:0] copy;

  always_ff @(posedge clk) begin
    if (insert) copy[insert_index] <= insert_req;
  end

  a_pick_request :
  assert property (pick_valid |-> pick_req == copy[pick_index])
  else $error("replay: offered entry %0d does not carry its inserted request", pick_index);

  for (genvar i = 0; i < REPLAY_ENTRIES; i++) begin : g_line
    a_entry_line :
    assert property (entry_valid[i] |-> entry_line[i] == copy[i].addr[ADDR_W-1:OFFSET_W])
    else $error("replay: entry %0d line does not match its request", i);
  end

  // The read enable is the OR of the entries ready in the next cycle, not the pick itself.
  a_read_enable :
  assert property (ram_read == read_pick[REPLAY_W])
  else $error("replay: request RAM read enable %0b without a matching pick", ram_read);

  // The register-file macros leave a read and a write of one row in one cycle undefined.
  a_ram_rows :
  assert property (ram_read && insert |-> read_pick[REPLAY_W-1:0] != insert_index)
  else $error("replay: request row %0d read and written in one cycle", insert_index);

endmodule
`endif
