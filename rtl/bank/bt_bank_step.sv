// P3 decision of power and maintenance passes: set/way steps and MRAM tag-row reads and writes.
module bt_bank_step
  import bt_pkg::*;
  import bt_bank_pkg::*;
#(
    parameter  int SETS  = 1024,
    localparam int SET_W = $clog2(SETS),
    localparam int TAG_W = LINE_ADDR_W - 2 - SET_W
) (
    input logic [BANK_W-1:0] bank_id,  // constant, tied off in bt_l2
    // P3 pass and its row
    // The pass arrives whole, and a step reads only its set, way, operation and row data.
    /* verilator lint_off UNUSEDSIGNAL */
    input pass_t pass,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_WAYS-1:0][TAG_W-1:0] tag,
    input logic [NUM_WAYS-1:0][SIG_INDEX_W-1:0] sig,
    input way_state_t [NUM_WAYS-1:0] state,  // uncorrectable ways dropped
    input logic [NUM_WAYS-1:0] way_valid,
    input logic line_busy,  // a table holds the line

    // lookup of a by-address operation
    input logic                 l2_hit,
    input logic [    WAY_W-1:0] hit_way,
    input logic                 sf_hit,
    input logic [NUM_CORES-1:0] presence,
    input logic                 exclusive,
    input logic                 bi_free_found,
    input logic [  EVICT_W-1:0] evict_next_index,

    // outcome
    output logic                                           ok,
    output way_state_t   [  NUM_WAYS-1:0]                  new_state,
    output logic         [  NUM_WAYS-1:0]                  tag_write,
    output logic         [  NUM_WAYS-1:0][      TAG_W-1:0] new_tag,
    output logic         [  NUM_WAYS-1:0][SIG_INDEX_W-1:0] new_sig,
    output evict_alloc_t                                   evict_alloc,
    output logic                                           sram_valid,
    output logic         [           1:0]                  sram_way,
    output logic                                           mram_read,
    output logic         [MRAM_WAY_W-1:0]                  mram_way,
    output logic         [MRAM_TAG_W-1:0]                  mram_tag,
    output logic                                           event_push,
    output place_event_t                                   event_data,

    // snoops of a by-address operation through a back-invalidation entry
    output logic                 backinv_alloc,
    output logic                 backinv_clean,  // CleanShared snoop, else CleanInvalid
    output logic [NUM_CORES-1:0] bi_mask,
    output logic                 sf_drop,

    // tag-row response
    output logic                            rsp_valid,
    output logic [MRAM_WAYS-1:0][TAG_W-1:0] rsp_tag,
    output logic [MRAM_WAYS-1:0]            rsp_line_valid,
    output logic [MRAM_WAYS-1:0]            rsp_dirty,
    output logic [MRAM_WAYS-1:0]            rsp_poison,
    output logic [MRAM_WAYS-1:0]            rsp_retired
);

  // STEP LINE
  logic [WAY_W-1:0] way;
  logic [SET_W-1:0] set;
  logic [LINE_ADDR_W-1:0] line;
  logic by_address;
  logic invalidate;
  logic write_back;
  logic line_valid;

  assign by_address = pass.step_op == MAINT_CLEAN_ADDR || pass.step_op == MAINT_CLEAN_INV_ADDR;
  assign way = by_address ? hit_way : pass.index[WAY_W-1:0];
  assign set = pass.line[2+:SET_W];
  assign line = by_address ? pass.line : line_of({tag[way], set}, bank_id);
  assign invalidate = pass.step_op != MAINT_CLEAN_SET_WAY && pass.step_op != MAINT_CLEAN_ADDR;
  assign write_back = pass.step_op != MAINT_INVALIDATE_SET_WAY;
  assign line_valid = by_address ? l2_hit : way_valid[way];

  // TAG-ROW DATA
  // A tag write carries the row in the pass data: tags, then valid, dirty, poison and retired.
  localparam int ROW_TAGS_W = MRAM_WAYS * TAG_W;

  logic [MRAM_WAYS-1:0][TAG_W-1:0] write_tags;
  logic [MRAM_WAYS-1:0] write_valid;
  logic [MRAM_WAYS-1:0] write_dirty;
  logic [MRAM_WAYS-1:0] write_poison;
  logic [MRAM_WAYS-1:0] write_retired;

  always_comb begin
    for (int w = 0; w < MRAM_WAYS; w++) write_tags[w] = pass.data[w*TAG_W+:TAG_W];
  end

  assign write_valid   = pass.data[ROW_TAGS_W+:MRAM_WAYS];
  assign write_dirty   = pass.data[ROW_TAGS_W+MRAM_WAYS+:MRAM_WAYS];
  assign write_poison  = pass.data[ROW_TAGS_W+2*MRAM_WAYS+:MRAM_WAYS];
  assign write_retired = pass.data[ROW_TAGS_W+3*MRAM_WAYS+:MRAM_WAYS];

  // DECISION
  always_comb begin
    ok = 1'b1;
    new_state = state;
    tag_write = '0;
    new_tag = tag;
    new_sig = sig;
    evict_alloc = '0;
    evict_alloc.line = line;
    evict_alloc.poison = state[way].poison;
    evict_alloc.source = way >= WAY_W'(SRAM_WAYS) ? DATA_MRAM : DATA_SRAM;
    sram_valid = 1'b0;
    sram_way = way[1:0];
    mram_read = 1'b0;
    mram_way = MRAM_WAY_W'(way - WAY_W'(SRAM_WAYS));
    mram_tag = tag_evict(evict_next_index);
    event_push = 1'b0;
    event_data = '0;
    event_data.sig_index = sig[way];
    event_data.eviction = 1'b1;
    event_data.reused = state[way].reused;
    backinv_alloc = 1'b0;
    backinv_clean = pass.step_op == MAINT_CLEAN_ADDR;
    bi_mask = presence;
    sf_drop = 1'b0;

    if (pass.source == SOURCE_TAG) begin
      // TAG ROWS
      // Written lines become E with the given bits, and the SRAM ways are left as they are.
      if (pass.index[0]) begin
        for (int w = 0; w < MRAM_WAYS; w++) begin
          tag_write[SRAM_WAYS+w] = 1'b1;
          new_tag[SRAM_WAYS+w] = write_tags[w];
          new_sig[SRAM_WAYS+w] = '0;
          new_state[SRAM_WAYS+w] = '0;
          new_state[SRAM_WAYS+w].retired = write_retired[w];
          if (write_valid[w]) begin
            new_state[SRAM_WAYS+w].state  = MESI_E;
            new_state[SRAM_WAYS+w].dirty  = write_dirty[w];
            new_state[SRAM_WAYS+w].poison = write_poison[w];
          end
        end
      end
    end else if (by_address && !line_busy && (invalidate ? presence != '0 : exclusive)) begin
      // SNOOPS BY ADDRESS
      // Holders are snooped through a back-invalidation entry. The operation is not finished
      // by this pass and runs again, held by the entry, until the responses are in.
      backinv_alloc = 1'b1;
      sf_drop = invalidate;
      if (!bi_free_found) ok = 1'b0;
    end else if (line_valid || (by_address && sf_hit)) begin
      // SET/WAY STEPS AND THE L2 COPY OF A BY-ADDRESS OPERATION
      // The line waits while a table holds it. Set/way steps leave the snoop-filter entry
      // alone, and a clean-invalidate by address drops it once no core holds the line.
      sf_drop = by_address && invalidate && sf_hit;
      if (line_valid && invalidate) begin
        new_state[way] = '0;
        new_state[way].retired = state[way].retired;
        event_push = 1'b1;
      end
      if (line_valid && state[way].dirty && write_back) begin
        new_state[way].dirty = 1'b0;
        evict_alloc.valid = 1'b1;
        if (way >= WAY_W'(SRAM_WAYS)) mram_read = 1'b1;
        else sram_valid = 1'b1;
      end
    end
    if (!ok || (line_busy && pass.source == SOURCE_STEP && (by_address || line_valid))) begin
      ok = 1'b0;
      new_state = state;
      evict_alloc.valid = 1'b0;
      sram_valid = 1'b0;
      mram_read = 1'b0;
      event_push = 1'b0;
      backinv_alloc = 1'b0;
      sf_drop = 1'b0;
    end
  end

  // TAG-ROW RESPONSE
  always_comb begin
    rsp_valid = pass.valid && pass.source == SOURCE_TAG && !pass.index[0];
    for (int w = 0; w < MRAM_WAYS; w++) begin
      rsp_tag[w] = tag[SRAM_WAYS+w];
      rsp_line_valid[w] = way_valid[SRAM_WAYS+w];
      rsp_dirty[w] = state[SRAM_WAYS+w].dirty;
      rsp_poison[w] = state[SRAM_WAYS+w].poison;
      rsp_retired[w] = state[SRAM_WAYS+w].retired;
    end
  end

endmodule
