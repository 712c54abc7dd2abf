// Reference model of the placement predictor, written from the placement rules of the specification.
package bt_ref_place_pkg;

  import bt_pkg::*;

  localparam int COUNT_W = 8;
  localparam int DEAD_W = 2;
  localparam logic [ENERGY_SUM_W-1:0] SUM_MAX = '1;
  localparam int WEIGHT_MAX = (1 << LOG_WEIGHT_W) - 1;

  typedef struct packed {
    logic [LOG_WEIGHT_W-1:0] sram_weight;  // magnitude of a non-positive log weight
    logic [LOG_WEIGHT_W-1:0] mram_weight;
    logic [DEAD_W-1:0]       dead;
    logic                    trained;
    logic [COUNT_W-1:0]      accesses;
    logic [COUNT_W-1:0]      writes;
    logic [ENERGY_SUM_W-1:0] sram_sum;
    logic [ENERGY_SUM_W-1:0] mram_sum;
  } place_entry_t;

  typedef enum int {
    CLASS_READ_ONLY,
    CLASS_WRITE_ONLY,
    CLASS_READ_WRITE
  } window_class_e;

  // Reset values of the registers behind place_cfg_t
  function automatic place_cfg_t default_cfg();
    place_cfg_t cfg;
    cfg.window = 8'd20;
    cfg.inc_ro = 8'd1;
    cfg.inc_wo = 8'd2;
    cfg.inc_rw = 8'd3;
    cfg.e_sram_rd = 16'd180;
    cfg.e_sram_wr = 16'd180;
    cfg.e_mram_rd = 16'd80;
    cfg.e_mram_wr = 16'd690;
    cfg.e_tag_rd = 16'd10;
    cfg.e_tag_wr = 16'd10;
    cfg.e_mem_rd = 16'd2000;
    cfg.e_mem_wr = 16'd2000;
    cfg.debug_index = '0;
    return cfg;
  endfunction

  function automatic logic [ENERGY_SUM_W-1:0] add_saturate(input logic [ENERGY_SUM_W-1:0] sum,
                                                           input longint unsigned amount);
    longint unsigned total;
    total = longint'(sum) + amount;
    return (total > longint'(SUM_MAX)) ? SUM_MAX : ENERGY_SUM_W'(total);
  endfunction

  // Terms added to the SRAM and MRAM sums by one access
  function automatic void energy_terms(input place_cfg_t cfg, input bit is_write,
                                       input reuse_e reuse, output longint unsigned sram_term,
                                       output longint unsigned mram_term);
    longint unsigned tag, sram, mram, memory;
    tag = 64'(is_write ? cfg.e_tag_wr : cfg.e_tag_rd);
    sram = 64'(is_write ? cfg.e_sram_wr : cfg.e_sram_rd);
    mram = 64'(is_write ? cfg.e_mram_wr : cfg.e_mram_rd);
    memory = 64'(cfg.e_mem_rd);  // a miss reads the line, whatever the access
    case (reuse)
      REUSE_SHORT: begin
        sram_term = sram;
        mram_term = mram;
      end
      REUSE_MEDIUM: begin
        sram_term = memory;
        mram_term = tag + mram;
      end
      default: begin
        // the fill writes the line into the region, whatever the access
        sram_term = tag + 64'(cfg.e_sram_wr) + memory;
        mram_term = tag + 64'(cfg.e_mram_wr) + memory;
      end
    endcase
  endfunction

  function automatic window_class_e class_of(input place_entry_t entry);
    if (entry.writes == 0) return CLASS_READ_ONLY;
    if (entry.writes == entry.accesses) return CLASS_WRITE_ONLY;
    return CLASS_READ_WRITE;
  endfunction

  // Ratio test of a closed window, in 64-bit arithmetic so that nothing overflows
  function automatic bit favours_mram(input window_class_e window_class,
                                      input logic [ENERGY_SUM_W-1:0] sram_sum,
                                      input logic [ENERGY_SUM_W-1:0] mram_sum);
    longint s, m, scaled;
    s = longint'(sram_sum);
    m = longint'(mram_sum);
    case (window_class)
      CLASS_READ_ONLY: scaled = s + (s >> 5) + (s >> 6);
      CLASS_WRITE_ONLY: scaled = s - (s >> 5) - (s >> 6);
      default: scaled = s;
    endcase
    return scaled > m;
  endfunction

  // Raise one log weight by the increment and renormalize so that the larger one is zero
  function automatic void raise_weight(inout place_entry_t entry, input bit to_mram,
                                       input int increment);
    int a, b, larger;
    a = -int'(entry.sram_weight);
    b = -int'(entry.mram_weight);
    if (to_mram) b += increment;
    else a += increment;
    larger = (a > b) ? a : b;
    entry.sram_weight = LOG_WEIGHT_W'((larger - a > WEIGHT_MAX) ? WEIGHT_MAX : larger - a);
    entry.mram_weight = LOG_WEIGHT_W'((larger - b > WEIGHT_MAX) ? WEIGHT_MAX : larger - b);
  endfunction

  function automatic place_entry_t train(input place_entry_t entry, input place_event_t event_in,
                                         input place_cfg_t cfg);
    place_entry_t next;
    longint unsigned sram_term, mram_term;
    logic [COUNT_W-1:0] window;
    window_class_e window_class;
    int increment;
    bit to_mram;
    next = entry;

    // eviction: dead counter only
    if (event_in.eviction) begin
      if (!event_in.reused && next.dead != 2'd3) next.dead = next.dead + 2'd1;
      if (event_in.reused && next.dead != 2'd0) next.dead = next.dead - 2'd1;
      return next;
    end

    // access
    energy_terms(cfg, event_in.is_write, event_in.reuse, sram_term, mram_term);
    next.accesses = next.accesses + 8'd1;
    if (event_in.is_write) next.writes = next.writes + 8'd1;
    next.sram_sum = add_saturate(next.sram_sum, sram_term);
    next.mram_sum = add_saturate(next.mram_sum, mram_term);

    // window end
    window = (cfg.window == 0) ? 8'd1 : cfg.window;
    if (next.accesses != window) return next;
    window_class = class_of(next);
    case (window_class)
      CLASS_READ_ONLY: increment = int'(cfg.inc_ro);
      CLASS_WRITE_ONLY: increment = int'(cfg.inc_wo);
      default: increment = int'(cfg.inc_rw);
    endcase
    to_mram = favours_mram(window_class, next.sram_sum, next.mram_sum);
    raise_weight(next, to_mram, increment);
    next.accesses = '0;
    next.writes   = '0;
    next.sram_sum = '0;
    next.mram_sum = '0;
    next.trained  = 1'b1;
    return next;
  endfunction

  // EVENTS OF THE TRAINING RULES
  // ReadShared, ReadUnique and CleanUnique with data train as reads, Atomic and a taken
  // WriteBack as writes. The caller decides whether the access trains at all (a CleanUnique
  // answered with Ack, a dropped WriteBack, an Evict or a clean request does not).
  function automatic bit trains_as_write(input req_op_e opcode);
    return opcode == REQ_ATOMIC || opcode == REQ_WRITE_BACK;
  endfunction

  function automatic place_event_t demand_event(input int index, input req_op_e opcode,
                                                input reuse_e reuse);
    place_event_t event_out;
    event_out = '0;
    event_out.sig_index = SIG_INDEX_W'(index);
    event_out.is_write = trains_as_write(opcode);
    event_out.reuse = reuse;
    return event_out;
  endfunction

  // A line that leaves the L2 by eviction, invalidation or retirement
  function automatic place_event_t leave_event(input int index, input bit reused);
    place_event_t event_out;
    event_out = '0;
    event_out.sig_index = SIG_INDEX_W'(index);
    event_out.eviction = 1'b1;
    event_out.reused = reused;
    return event_out;
  endfunction

  function automatic place_decision_t decision_of(input place_entry_t entry);
    place_decision_t decision;
    decision.valid = entry.trained && (entry.sram_weight != entry.mram_weight);
    decision.mram  = entry.mram_weight < entry.sram_weight;
    decision.dead  = entry.dead == 2'd3;
    return decision;
  endfunction

  // PRED_DATA0 to PRED_DATA2 of one entry
  function automatic logic [2:0][31:0] pred_data_of(input place_entry_t entry);
    logic [2:0][31:0] words;
    words = '0;
    words[0][7:0] = entry.sram_weight;
    words[0][15:8] = entry.mram_weight;
    words[0][17:16] = entry.dead;
    words[0][18] = entry.trained;
    words[0][26:19] = entry.accesses;
    words[1][19:0] = entry.sram_sum;
    words[2][19:0] = entry.mram_sum;
    words[2][27:20] = entry.writes;
    return words;
  endfunction

  // Field by field comparison of PRED_DATA with the model; an empty string means equal
  function automatic string pred_data_diff(input logic [2:0][31:0] seen,
                                           input logic [2:0][31:0] expected);
    string text;
    text = "";
    if (seen[0][7:0] !== expected[0][7:0]) begin
      text = {text, $sformatf(" sram_weight %0d/%0d", seen[0][7:0], expected[0][7:0])};
    end
    if (seen[0][15:8] !== expected[0][15:8]) begin
      text = {text, $sformatf(" mram_weight %0d/%0d", seen[0][15:8], expected[0][15:8])};
    end
    if (seen[0][17:16] !== expected[0][17:16]) begin
      text = {text, $sformatf(" dead %0d/%0d", seen[0][17:16], expected[0][17:16])};
    end
    if (seen[0][18] !== expected[0][18]) begin
      text = {text, $sformatf(" trained %0d/%0d", seen[0][18], expected[0][18])};
    end
    if (seen[0][26:19] !== expected[0][26:19]) begin
      text = {text, $sformatf(" accesses %0d/%0d", seen[0][26:19], expected[0][26:19])};
    end
    if (seen[1][19:0] !== expected[1][19:0]) begin
      text = {text, $sformatf(" sram_sum %0d/%0d", seen[1][19:0], expected[1][19:0])};
    end
    if (seen[2][19:0] !== expected[2][19:0]) begin
      text = {text, $sformatf(" mram_sum %0d/%0d", seen[2][19:0], expected[2][19:0])};
    end
    if (seen[2][27:20] !== expected[2][27:20]) begin
      text = {text, $sformatf(" writes %0d/%0d", seen[2][27:20], expected[2][27:20])};
    end
    if ({seen[0][31:27], seen[1][31:20], seen[2][31:28]} !== '0)
      text = {text, " reserved bits set"};
    return text;
  endfunction

  // ENTRY TABLE
  class bt_ref_place;
    place_entry_t entries[PLACE_ENTRIES];
    bit touched[PLACE_ENTRIES];
    logic [7:0] decisions_seen[PLACE_ENTRIES];  // every decision value an entry has had, as a mask
    longint unsigned applied;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (entries[i]) begin
        entries[i] = '0;
        touched[i] = 0;
        decisions_seen[i] = 8'b1;  // the all-zero decision
      end
      applied = 0;
    endfunction

    // Events are applied in the order the predictor accepted them
    function void apply(input place_event_t event_in, input place_cfg_t cfg);
      int index;
      index = int'(event_in.sig_index);
      entries[index] = train(entries[index], event_in, cfg);
      touched[index] = 1;
      decisions_seen[index][3'(decision_of(entries[index]))] = 1'b1;
      applied++;
    endfunction

    function place_decision_t decision(input int index);
      return decision_of(entries[index]);
    endfunction

    function bit decision_was_seen(input int index, input place_decision_t value);
      return decisions_seen[index][3'(value)];
    endfunction

    function logic [2:0][31:0] pred_data(input int index);
      return pred_data_of(entries[index]);
    endfunction
  endclass

endpackage
