// Entry layout, pipeline records and arithmetic of the placement predictor.
package bt_place_pkg;
  import bt_pkg::*;

  // SIZES
  localparam int SLICE_INDEX_W = SIG_INDEX_W - CORE_W;
  localparam int RAM_INDEX_W = SLICE_INDEX_W - 1;  // two RAMs per slice by index parity
  localparam int RAM_ENTRIES = 1 << RAM_INDEX_W;
  localparam int COUNT_W = 8;
  localparam int ENERGY_TERM_W = ENERGY_WEIGHT_W + 2;  // up to three weights
  localparam int RATIO_W = ENERGY_SUM_W + 2;  // S plus or minus its two shifts, and M
  localparam int WEIGHT_DIFF_W = LOG_WEIGHT_W + 2;
  localparam int HISTORY_DEPTH = 4;  // writes that a weight read can miss, see the slice
  localparam int UPDATE_FIFO_DEPTH = 4;

  // ENTRY
  typedef struct packed {
    logic [COUNT_W-1:0]      access_count;
    logic [COUNT_W-1:0]      write_count;
    logic [ENERGY_SUM_W-1:0] sram_sum;
    logic [ENERGY_SUM_W-1:0] mram_sum;
  } window_t;

  typedef struct packed {
    logic [LOG_WEIGHT_W-1:0] sram_weight;  // magnitude of a non-positive log weight
    logic [LOG_WEIGHT_W-1:0] mram_weight;
    logic [1:0]              dead;
    logic                    trained;
  } weights_t;

  typedef struct packed {
    window_t  window;
    weights_t weights;
  } entry_t;

  // EVENTS
  typedef struct packed {
    logic [ENERGY_TERM_W-1:0] sram;
    logic [ENERGY_TERM_W-1:0] mram;
  } energy_terms_t;

  typedef energy_terms_t [1:0][2:0] energy_table_t;  // [is_write][reuse]

  typedef struct packed {
    logic [SLICE_INDEX_W-1:0] index;
    logic                     eviction;
    logic                     is_write;
    logic                     reused;
    energy_terms_t            energy;
  } slice_event_t;

  typedef enum logic [1:0] {
    CLASS_READ_ONLY  = 2'd0,
    CLASS_WRITE_ONLY = 2'd1,
    CLASS_READ_WRITE = 2'd2
  } window_class_e;

  typedef struct packed {
    logic [SIG_INDEX_W-1:0] index;
    place_decision_t        decision;
  } place_update_t;

  // ARITHMETIC
  function automatic logic [ENERGY_SUM_W-1:0] add_saturate(input logic [ENERGY_SUM_W-1:0] sum,
                                                           input logic [ENERGY_TERM_W-1:0] term);
    logic [ENERGY_SUM_W:0] total;
    total = {1'b0, sum} + (ENERGY_SUM_W + 1)'(term);
    return total[ENERGY_SUM_W] ? '1 : total[ENERGY_SUM_W-1:0];
  endfunction

  function automatic logic [LOG_WEIGHT_W-1:0] clamp_weight(input logic [WEIGHT_DIFF_W-1:0] value);
    return (value > WEIGHT_DIFF_W'((1 << LOG_WEIGHT_W) - 1)) ? '1 : value[LOG_WEIGHT_W-1:0];
  endfunction

  // One weight is raised by the increment, then both are shifted so that the larger is zero.
  // With d the raised weight less the other one, as signed values, the raised weight becomes
  // zero and the other min(255, d) when d is not negative, else the raised one becomes
  // min(255, -d) and the other zero.
  function automatic weights_t raise_weight(input weights_t old, input logic mram,
                                            input logic [7:0] increment);
    logic signed [WEIGHT_DIFF_W-1:0] raised;
    logic signed [WEIGHT_DIFF_W-1:0] other;
    logic signed [WEIGHT_DIFF_W-1:0] difference;
    logic [LOG_WEIGHT_W-1:0] raised_new;
    logic [LOG_WEIGHT_W-1:0] other_new;
    weights_t result;
    raised = signed'(WEIGHT_DIFF_W'(mram ? old.mram_weight : old.sram_weight));
    other = signed'(WEIGHT_DIFF_W'(mram ? old.sram_weight : old.mram_weight));
    difference = signed'(WEIGHT_DIFF_W'(increment)) - raised + other;
    if (difference >= 0) begin
      raised_new = '0;
      other_new  = clamp_weight(unsigned'(difference));
    end else begin
      raised_new = clamp_weight(unsigned'(-difference));
      other_new  = '0;
    end
    result = old;
    result.sram_weight = mram ? other_new : raised_new;
    result.mram_weight = mram ? raised_new : other_new;
    return result;
  endfunction

  function automatic place_decision_t decision_of(input weights_t weights);
    place_decision_t decision;
    decision.valid = weights.trained && (weights.sram_weight != weights.mram_weight);
    decision.mram  = weights.mram_weight < weights.sram_weight;
    decision.dead  = weights.dead == 2'd3;
    return decision;
  endfunction

endpackage
