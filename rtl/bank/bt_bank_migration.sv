// P3 decision of a migration step pass on the row as read.
module bt_bank_migration
  import bt_pkg::*;
  import bt_bank_pkg::*;
  import bt_migrate_pkg::*;
#(
    parameter  int SETS  = 1024,
    localparam int SET_W = $clog2(SETS),
    localparam int TAG_W = LINE_ADDR_W - 2 - SET_W
) (
    input logic [BANK_W-1:0] bank_id,  // constant, tied off in bt_l2
    // Records arrive whole, and a step reads only its own fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input pass_t                      pass,
    input bank_cfg_t                  cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [SRAM_PAIRS-1:0] pair_off,

    // L2 row
    input logic       [NUM_WAYS-1:0][      TAG_W-1:0] tag,
    input logic       [NUM_WAYS-1:0][SIG_INDEX_W-1:0] sig,
    input way_state_t [NUM_WAYS-1:0]                  state,        // uncorrectable ways dropped
    input logic       [NUM_WAYS-1:0][      WAY_W-1:0] age,
    input logic       [NUM_WAYS-1:0]                  way_valid,
    input logic       [NUM_WAYS-1:0]                  way_held,     // named by an MSHR
    input logic       [NUM_WAYS-1:0]                  way_backinv,
    input logic                                       line_held,    // a table holds the hot line

    // MRAM way for a demoted line, from victim choice in the MRAM region
    input logic             no_mram_way,
    input logic             victim_found,
    input logic [WAY_W-1:0] victim_way,
    input logic             victim_valid,
    input logic             victim_dirty,

    // snoop filter of the demoted line
    input logic                 sf_hit,
    input logic                 exclusive,
    input logic [NUM_CORES-1:0] presence,

    input logic [EVICT_W-1:0] evict_next_index,

    // outcome
    output logic                                           ok,
    output result_e                                        result,
    output way_state_t   [  NUM_WAYS-1:0]                  new_state,
    output logic         [  NUM_WAYS-1:0][      WAY_W-1:0] new_age,
    output logic         [  NUM_WAYS-1:0]                  tag_write,
    output logic         [  NUM_WAYS-1:0][      TAG_W-1:0] new_tag,
    output logic         [  NUM_WAYS-1:0][SIG_INDEX_W-1:0] new_sig,
    output evict_alloc_t                                   evict_alloc,
    output logic                                           sram_valid,
    output logic                                           sram_write,
    output logic         [           1:0]                  sram_way,
    output logic                                           mram_read,
    output logic                                           mram_write,
    output logic         [MRAM_WAY_W-1:0]                  mram_way,
    output logic         [MRAM_TAG_W-1:0]                  mram_tag,
    output logic                                           event_push,
    output place_event_t                                   event_data,
    output logic                                           cold_write    // C goes to row m
);

  // STEP FIELDS
  step_e kind;
  logic [SET_W-1:0] set;
  logic [WAY_W-1:0] hot_way;
  logic [WAY_W-1:0] cold_way;
  logic [TAG_W-1:0] hot_tag;
  logic [TAG_W-1:0] cold_tag;
  logic cold_valid;
  way_state_t cold_state;

  assign kind = step_e'(pass.migrate.kind);
  assign set = pass.line[2+:SET_W];
  assign hot_way = pass.migrate.mram_way;
  assign cold_way = pass.migrate.sram_way;
  assign hot_tag = pass.line[LINE_ADDR_W-1-:TAG_W];
  assign cold_tag = pass.migrate.cold_line[LINE_ADDR_W-1-:TAG_W];
  assign cold_valid = pass.migrate.cold_valid;
  assign cold_state = pass.migrate.cold_state;

  // SWAP CHECKS
  logic hot_in_place;
  logic cold_in_place;
  logic cold_usable;
  logic lines_free;

  always_comb begin
    hot_in_place = way_valid[hot_way] && tag[hot_way] == hot_tag && !state[hot_way].retired;
    cold_in_place = cold_valid ? way_valid[cold_way] && tag[cold_way] == cold_tag
        : !way_valid[cold_way];
    cold_usable = cfg.sram_way_mask[pass.core][cold_way[1:0]] && !state[cold_way].retired
        && !pair_off[cold_way[1]];
    lines_free = state[hot_way].state != MESI_M && !(cold_valid && state[cold_way].state == MESI_M)
        && !way_held[hot_way] && !way_held[cold_way] && !way_backinv[hot_way]
        && !way_backinv[cold_way] && !line_held;
  end

  // DECISION
  always_comb begin
    way_state_t moved;

    ok = 1'b1;
    result = RESULT_DONE;
    new_state = state;
    new_age = age;
    tag_write = '0;
    new_tag = tag;
    new_sig = sig;
    evict_alloc = '0;
    evict_alloc.line = pass.line;
    evict_alloc.poison = cold_state.poison;
    sram_valid = 1'b0;
    sram_write = 1'b0;
    sram_way = cold_way[1:0];
    mram_read = 1'b0;
    mram_write = 1'b0;
    mram_way = MRAM_WAY_W'(hot_way - WAY_W'(SRAM_WAYS));
    mram_tag = tag_migrate(pass.migrate.buffer);
    event_push = 1'b0;
    event_data = '0;
    event_data.sig_index = pass.migrate.cold_sig;
    event_data.eviction = 1'b1;
    event_data.reused = cold_state.reused;
    cold_write = 1'b0;
    moved = '0;

    case (kind)
      // The partner comes back with the result, the hot line later from the controller.
      STEP_READ: begin
        if (hot_in_place && cold_in_place && cold_usable && lines_free) begin
          sram_valid = cold_valid;
          mram_read  = 1'b1;
        end else begin
          result = RESULT_CANCEL;
        end
      end

      // Both entries are rewritten from the row as read here, so the states that reads from
      // the buffer gave the lines move with them.
      STEP_SWAP: begin
        if (hot_in_place && cold_in_place && cold_usable) begin
          tag_write[hot_way] = 1'b1;
          tag_write[cold_way] = 1'b1;
          new_tag[cold_way] = tag[hot_way];
          new_sig[cold_way] = sig[hot_way];
          moved = state[hot_way];
          moved.write_count = '0;
          moved.retired = state[cold_way].retired;
          new_state[cold_way] = moved;
          new_tag[hot_way] = '0;
          new_sig[hot_way] = '0;
          new_state[hot_way] = '0;
          new_state[hot_way].retired = state[hot_way].retired;
          if (cold_valid) begin
            new_tag[hot_way] = tag[cold_way];
            new_sig[hot_way] = sig[cold_way];
            moved = state[cold_way];
            moved.write_count = '0;
            moved.retired = state[hot_way].retired;
            new_state[hot_way] = moved;
          end
          new_age = touch(age, cold_way);
          sram_valid = 1'b1;
          sram_write = 1'b1;
          mram_write = cold_valid;
          cold_write = cold_valid;
        end else begin
          result = RESULT_CANCEL;
        end
      end

      // The MRAM victim leaves as in an allocating pass. The demoted line's MESI state follows
      // the snoop filter, because reads answered from the buffer may have changed it.
      STEP_DEMOTE: begin
        if (no_mram_way) begin
          result = RESULT_CANCEL;
        end else if (!victim_found) begin
          result = RESULT_RETRY;
        end else begin
          mram_way = MRAM_WAY_W'(victim_way - WAY_W'(SRAM_WAYS));
          if (victim_valid) begin
            event_push = 1'b1;
            event_data.sig_index = sig[victim_way];
            event_data.reused = state[victim_way].reused;
          end
          if (victim_dirty) begin
            evict_alloc.valid = 1'b1;
            evict_alloc.line = line_of({tag[victim_way], set}, bank_id);
            evict_alloc.poison = state[victim_way].poison;
            evict_alloc.source = DATA_MRAM;
            mram_read = 1'b1;
            mram_tag = tag_evict(evict_next_index);
          end
          moved = cold_state;
          moved.state = state_from_filter(sf_hit, exclusive, presence);
          moved.write_count = '0;
          moved.retired = 1'b0;
          tag_write[victim_way] = 1'b1;
          new_tag[victim_way] = cold_tag;
          new_sig[victim_way] = pass.migrate.cold_sig;
          new_state[victim_way] = moved;
          new_age = touch(age, victim_way);
          mram_write = 1'b1;
        end
      end

      // The buffer holds the only copy: a dirty line goes to memory, a clean one is dropped.
      STEP_GIVE_UP: begin
        event_push = 1'b1;
        if (cold_state.dirty) begin
          evict_alloc.valid  = 1'b1;
          evict_alloc.source = DATA_NONE;
        end
      end

      default: ;
    endcase

    if (result != RESULT_DONE) begin
      ok = 1'b0;
      new_state = state;
      new_age = age;
      tag_write = '0;
      evict_alloc.valid = 1'b0;
      sram_valid = 1'b0;
      sram_write = 1'b0;
      mram_read = 1'b0;
      mram_write = 1'b0;
      event_push = 1'b0;
      cold_write = 1'b0;
    end
  end

endmodule
