// Learned placement predictor: four per-core slices behind an event crossbar from the banks.
module bt_place
  import bt_pkg::*;
  import bt_place_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
           bt_place_if.place             place_if [NUM_BANKS],
    input  place_cfg_t                   cfg,
    output logic             [2:0][31:0] pred_data
);

  // BANK EVENTS
  logic [NUM_BANKS-1:0] bank_valid;
  logic [NUM_BANKS-1:0] bank_ready;
  place_event_t [NUM_BANKS-1:0] bank_event;
  logic update_valid;
  logic [SIG_INDEX_W-1:0] update_index;
  place_decision_t update_decision;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign bank_valid[bank] = place_if[bank].event_valid;
    assign bank_event[bank] = place_if[bank].event_data;
    assign place_if[bank].event_ready = bank_ready[bank];
    assign place_if[bank].update_valid = update_valid;
    assign place_if[bank].update_index = update_index;
    assign place_if[bank].update_decision = update_decision;
  end

  // CROSSBAR
  logic [NUM_CORES-1:0] slice_valid;
  logic [NUM_CORES-1:0] slice_ready;
  place_event_t [NUM_CORES-1:0] slice_event;

  bt_place_xbar u_xbar (
      .clk        (clk),
      .rst_n      (rst_n),
      .bank_valid (bank_valid),
      .bank_ready (bank_ready),
      .bank_event (bank_event),
      .slice_valid(slice_valid),
      .slice_ready(slice_ready),
      .slice_event(slice_event)
  );

  // CONFIGURATION
  energy_table_t energy_table;
  logic [COUNT_W-1:0] window_last;
  logic [7:0] inc_ro;
  logic [7:0] inc_wo;
  logic [7:0] inc_rw;
  logic settling;

  bt_place_terms u_terms (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .energy_table(energy_table),
      .window_last (window_last),
      .inc_ro      (inc_ro),
      .inc_wo      (inc_wo),
      .inc_rw      (inc_rw),
      .settling    (settling)
  );

  // SLICES
  logic [NUM_CORES-1:0] update_push;
  logic [NUM_CORES-1:0][SLICE_INDEX_W-1:0] push_index;
  place_decision_t [NUM_CORES-1:0] push_decision;
  logic [NUM_CORES-1:0] update_full;
  entry_t [NUM_CORES-1:0] debug_entry;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_slice
    bt_place_slice u_slice (
        .clk            (clk),
        .rst_n          (rst_n),
        .event_valid    (slice_valid[core]),
        .event_ready    (slice_ready[core]),
        .event_data     (slice_event[core]),
        .energy_table   (energy_table),
        .window_last    (window_last),
        .inc_ro         (inc_ro),
        .inc_wo         (inc_wo),
        .inc_rw         (inc_rw),
        .debug_index    (cfg.debug_index[SLICE_INDEX_W-1:0]),
        .hold           (settling),
        .update_push    (update_push[core]),
        .update_index   (push_index[core]),
        .update_decision(push_decision[core]),
        .update_full    (update_full[core]),
        .debug_entry    (debug_entry[core])
    );
  end

  // UPDATE STREAM
  bt_place_update u_update (
      .clk            (clk),
      .rst_n          (rst_n),
      .push           (update_push),
      .push_index     (push_index),
      .push_decision  (push_decision),
      .full           (update_full),
      .update_valid   (update_valid),
      .update_index   (update_index),
      .update_decision(update_decision)
  );

  // DEBUG READ
  entry_t shown;

  assign shown = debug_entry[cfg.debug_index[SIG_INDEX_W-1-:CORE_W]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pred_data <= '0;
    end else begin
      pred_data[0] <= {
        5'b0,
        shown.window.access_count,
        shown.weights.trained,
        shown.weights.dead,
        shown.weights.mram_weight,
        shown.weights.sram_weight
      };
      pred_data[1] <= {12'b0, shown.window.sram_sum};
      pred_data[2] <= {4'b0, shown.window.write_count, shown.window.mram_sum};
    end
  end

endmodule
