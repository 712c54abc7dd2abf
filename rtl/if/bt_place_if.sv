// Bank to predictor: training events and decision-bit updates for the bank's copy.
interface bt_place_if;
  import bt_pkg::*;

  logic                   event_valid;
  logic                   event_ready;
  place_event_t           event_data;

  logic                   update_valid;
  logic [SIG_INDEX_W-1:0] update_index;
  place_decision_t        update_decision;

  modport bank(
      output event_valid,
      input event_ready,
      output event_data,
      input update_valid,
      input update_index,
      input update_decision
  );

  modport place(
      input event_valid,
      output event_ready,
      input event_data,
      output update_valid,
      output update_index,
      output update_decision
  );

endinterface
