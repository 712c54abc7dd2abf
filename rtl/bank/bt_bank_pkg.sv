// Types shared by the bank pipeline, its buffers and its checkers.
package bt_bank_pkg;
  import bt_pkg::*;

  // SIZES
  localparam int MSHR_W = $clog2(MSHRS);
  localparam int EVICT_W = $clog2(EVICT_ENTRIES);
  localparam int REPLAY_W = $clog2(REPLAY_ENTRIES);
  localparam int BACKINV_W = $clog2(BACKINV_ENTRIES);
  localparam int EGRESS_SLOT_W = $clog2(EGRESS_DEPTH);
  localparam int WRITE_SEQ_W = 6;  // outstanding writes stay below half of this range
  localparam int MRAM_TAG_W = 6;  // read destination, see MRAM READ TAGS
  localparam int EVENT_FIFO_DEPTH = 16;
  localparam int SNOOP_FIFO_DEPTH = 2;
  localparam int BACKINV_SLOT_BASE = MSHRS;

  // PASS SOURCES
  typedef enum logic [3:0] {
    SOURCE_SNOOP_RSP = 4'd0,
    SOURCE_MSHR      = 4'd1,
    SOURCE_REPLAY    = 4'd2,
    SOURCE_CORE      = 4'd3,
    SOURCE_RETIRE    = 4'd4,  // index is the way
    SOURCE_REFETCH   = 4'd5,  // drops a clean line whose data was uncorrectable
    SOURCE_STEP      = 4'd6,  // set/way step, index is the way
    SOURCE_TAG       = 4'd7,  // MRAM tag row, index 1 for a write with the row in the data
    SOURCE_SCRUB     = 4'd8,  // scrub read, index is the first way to look at
    SOURCE_MIGRATE   = 4'd9   // migration step, see migrate_step_t
  } source_e;

  // A migration step carries its buffer's fields. The pass line is the hot line of a swap and
  // the cold line of a demotion.
  typedef struct packed {
    logic [1:0]             kind;        // bt_migrate_pkg::step_e
    logic                   buffer;
    logic [WAY_W-1:0]       mram_way;
    logic [WAY_W-1:0]       sram_way;
    logic                   cold_valid;
    logic [LINE_ADDR_W-1:0] cold_line;
    logic [SIG_INDEX_W-1:0] cold_sig;
    way_state_t             cold_state;
  } migrate_step_t;

  typedef struct packed {
    logic                   valid;
    source_e                source;
    logic [3:0]             index;        // MSHR, replay entry or snoop slot
    logic [CORE_W-1:0]      core;
    req_op_e                opcode;
    logic [REQ_ID_W-1:0]    id;
    logic [LINE_ADDR_W-1:0] line;
    logic [OFFSET_W-1:0]    offset;
    logic [PC_W-1:0]        pc;
    amo_op_e                amo_op;
    logic                   amo_size64;
    logic [2*WORD_W-1:0]    operand;      // atomic operand and swap value
    logic                   prefetch;
    snp_rsp_e               snoop_rsp;
    logic                   poison;
    maint_op_e              step_op;
    logic                   step_maint;   // from the maintenance port, else from the sequencer
    logic                   scrub_exact;  // scrub of the line and way given, after a demand read
    migrate_step_t          migrate;
    logic [LINE_W-1:0]      data;
  } pass_t;

  typedef struct packed {
    pass_t                pass;
    logic [NUM_CORES-1:0] egress;  // reserved entries, one per core
    logic                 evict;   // reserved eviction entry
  } stage_t;

  // Swap or demotion asked for by a pass in P4. The hot line is the pass line.
  typedef struct packed {
    logic                   valid;
    logic                   demote;
    logic [WAY_W-1:0]       mram_way;
    logic [WAY_W-1:0]       sram_way;
    logic                   cold_valid;
    logic [LINE_ADDR_W-1:0] cold_line;
    logic [SIG_INDEX_W-1:0] cold_sig;
    way_state_t             cold_state;
  } migrate_req_t;

  // P1 address matches of a pass
  typedef struct packed {
    logic [MSHRS-1:0]           mshr;
    logic                       write;
    logic [WRITE_SEQ_W-1:0]     write_seq;
    logic [BACKINV_ENTRIES-1:0] backinv;
    logic [REPLAY_ENTRIES-1:0]  replay;
    logic [MIGRATE_BUFFERS-1:0] migrate_line;  // a migration buffer holds the line
    logic [MIGRATE_BUFFERS-1:0] migrate_set;   // a migration buffer holds the set
    logic                       migrate_data;  // the line's data came from its buffer
    logic [SIG_INDEX_W-1:0]     migrate_sig;   // signature of a demoted line in its buffer
  } match_t;

  // VICTIM CANDIDATES
  // The best way of one group (an SRAM pair or the MRAM region) for a pass, found in P2.
  typedef struct packed {
    logic             usable;     // the core may allocate in the group
    logic             found;      // a usable way is neither held nor under back-invalidation
    logic             backinv;    // a usable way waits for a back-invalidation
    logic [WAY_W-1:0] way;
    logic             invalid;
    logic [1:0]       frequency;
    logic [WAY_W-1:0] age;
  } victim_group_t;

  typedef struct packed {
    victim_group_t                  mram;
    victim_group_t [SRAM_PAIRS-1:0] pair;
  } victim_candidates_t;

  // WAITS
  typedef enum logic [3:0] {
    BLOCK_NONE        = 4'd0,
    BLOCK_MSHR        = 4'd1,
    BLOCK_WRITE       = 4'd2,
    BLOCK_BACKINV     = 4'd3,
    BLOCK_REPLAY      = 4'd4,
    BLOCK_ANY_MSHR    = 4'd5,  // no free MSHR
    BLOCK_ANY_EVICT   = 4'd6,
    BLOCK_ANY_BACKINV = 4'd7,
    BLOCK_MIGRATE     = 4'd8,  // a busy migration buffer
    BLOCK_STEP        = 4'd9,  // a set/way step refused too often on the line's way, id 1 for maintenance
    BLOCK_ANY_HOLD    = 4'd10  // every victim way or filter entry held by an MSHR or a migration
  } block_e;

  typedef struct packed {
    block_e                 kind;
    logic [WRITE_SEQ_W-1:0] id;
  } blocker_t;

  typedef struct packed {
    logic [MSHRS-1:0]           mshr;
    logic [BACKINV_ENTRIES-1:0] backinv;
    logic [REPLAY_ENTRIES-1:0]  replay;
    logic                       evict;
    logic [MIGRATE_BUFFERS-1:0] migrate;  // buffer became free
    logic [1:0]                 step;     // a step that requests wait behind ended: power, maintenance
  } release_t;

  // A set/way step refused eight times: new requests that hit its way wait behind it.
  typedef struct packed {
    logic                   valid;
    logic [LINE_ADDR_W-1:0] line;  // set bits only
    logic [WAY_W-1:0]       way;
  } step_bound_t;

  typedef struct packed {
    step_bound_t power;  // step of the power sequencer
    step_bound_t maint;  // set/way maintenance step
  } step_first_t;

  // A write with sequence number seq has its response once done_count has moved past it.
  function automatic logic write_done(input logic [WRITE_SEQ_W-1:0] seq,
                                      input logic [WRITE_SEQ_W-1:0] done_count);
    logic [WRITE_SEQ_W-1:0] distance;
    distance = done_count - seq - WRITE_SEQ_W'(1);
    return !distance[WRITE_SEQ_W-1];
  endfunction

  function automatic logic released(input blocker_t blocker, input release_t events);
    case (blocker.kind)
      BLOCK_NONE: return 1'b1;
      BLOCK_MSHR: return events.mshr[blocker.id[MSHR_W-1:0]];
      BLOCK_BACKINV: return events.backinv[blocker.id[BACKINV_W-1:0]];
      BLOCK_REPLAY: return events.replay[blocker.id[REPLAY_W-1:0]];
      BLOCK_ANY_MSHR: return |events.mshr;
      BLOCK_ANY_HOLD: return |events.mshr || |events.migrate;
      BLOCK_ANY_EVICT: return events.evict;
      BLOCK_ANY_BACKINV: return |events.backinv;
      BLOCK_MIGRATE: return events.migrate[blocker.id[0]];
      BLOCK_STEP: return events.step[blocker.id[0]];
      BLOCK_WRITE: return 1'b0;  // compared with the write-response count instead
      default: return 1'b0;
    endcase
  endfunction

  // MSHRS
  typedef enum logic [2:0] {
    MSHR_SNOOP = 3'd0,  // snoop responses outstanding
    MSHR_READ  = 3'd1,  // memory read not yet issued
    MSHR_FETCH = 3'd2,  // memory read or L2 copy read issued
    MSHR_READY = 3'd3,  // needs its completion pass
    MSHR_DRAIN = 3'd4,  // waiting for the write responses it caused
    MSHR_ACK   = 3'd5   // needs its acknowledgement pass
  } mshr_phase_e;

  typedef struct packed {
    logic valid;
    mshr_phase_e phase;
    req_op_e opcode;
    logic [LINE_ADDR_W-1:0] line;
    logic [CORE_W-1:0] core;
    logic [NUM_CORES-1:0] target;
    logic [NUM_CORES-1:0] target_prefetch;
    logic [NUM_CORES-1:0][REQ_ID_W-1:0] target_id;
    logic [NUM_CORES-1:0] snoop_pending;
    logic with_data;  // CleanUnique whose requester lost its copy
    logic hold_way;  // way below is reserved or holds the line
    logic allocate;  // way below is reserved for the fill
    logic [WAY_W-1:0] way;
    logic hold_sf;
    logic [SF_WAY_W-1:0] sf_way;
    logic [SIG_INDEX_W-1:0] sig;
    logic reused;  // WriteBack that moves a hit line, whose fill keeps the reused bit
    logic [OFFSET_W-1:0] offset;
    amo_op_e amo_op;
    logic amo_size64;
    logic [2*WORD_W-1:0] operand;
    logic has_data;
    logic poison;
    logic corrected;  // the L2 copy read into the buffer had a corrected error
    logic scrub;  // scrub read, rewritten, poisoned or dropped by its completion
    logic superseded;  // scrub whose line took newer data, so its completion writes nothing
    logic write_wait;
    logic [WRITE_SEQ_W-1:0] write_seq;
  } mshr_t;

  typedef enum logic [2:0] {
    MSHR_CMD_NONE       = 3'd0,
    MSHR_CMD_ALLOC      = 3'd1,
    MSHR_CMD_FREE       = 3'd2,
    MSHR_CMD_MERGE      = 3'd3,
    MSHR_CMD_SNOOP_DONE = 3'd4,
    MSHR_CMD_PHASE      = 3'd5,
    MSHR_CMD_SUPERSEDE  = 3'd6
  } mshr_cmd_e;

  typedef struct packed {
    mshr_cmd_e              cmd;
    logic [MSHR_W-1:0]      index;
    mshr_t                  entry;       // whole entry for alloc
    logic [CORE_W-1:0]      core;        // merge target or snoop responder
    logic [REQ_ID_W-1:0]    id;
    logic                   prefetch;
    logic                   data_valid;  // snoop data or write-back data into the buffer
    logic                   poison;
    mshr_phase_e            phase;       // next phase for snoop-done and phase commands
    logic                   write_wait;
    logic [WRITE_SEQ_W-1:0] write_seq;
    logic                   load_sram;   // the SRAM line read in P4 goes into the buffer in P5
  } mshr_cmd_t;

  // EGRESS
  typedef enum logic [1:0] {
    DATA_NONE = 2'd0,  // message carries no data or data is in the pass
    DATA_SRAM = 2'd1,  // decoded SRAM line arriving in P5
    DATA_MRAM = 2'd2   // tagged MRAM read returns later
  } data_source_e;

  typedef struct packed {
    logic         valid;
    core_msg_t    msg;
    data_source_e source;
  } egress_alloc_t;

  typedef struct packed {
    logic                   valid;
    logic [LINE_ADDR_W-1:0] line;
    data_source_e           source;
    logic                   poison;
  } evict_alloc_t;

  typedef struct packed {
    logic                   valid;
    logic [LINE_ADDR_W-1:0] line;
    logic [NUM_CORES-1:0]   pending;
    logic                   clean;    // CleanShared snoop of a clean by address
  } backinv_t;

  // MRAM READ TAGS
  // {1, 0, 0, eviction entry}, {1, 1, 0, MSHR}, {1, 0, 1, migration buffer} or
  // {0, 0, core, egress slot}
  localparam int MRAM_TAG_EVICT = MRAM_TAG_W - 1;
  localparam int MRAM_TAG_MSHR = MRAM_TAG_W - 2;
  localparam int MRAM_TAG_MIGRATE = MRAM_TAG_W - 3;

  function automatic logic [MRAM_TAG_W-1:0] tag_egress(input logic [CORE_W-1:0] core,
                                                       input logic [EGRESS_SLOT_W-1:0] slot);
    return MRAM_TAG_W'({core, slot});
  endfunction

  function automatic logic [MRAM_TAG_W-1:0] tag_evict(input logic [EVICT_W-1:0] index);
    return {3'b100, (MRAM_TAG_W - 3)'(index)};
  endfunction

  function automatic logic [MRAM_TAG_W-1:0] tag_mshr(input logic [MSHR_W-1:0] index);
    return {3'b110, (MRAM_TAG_W - 3)'(index)};
  endfunction

  function automatic logic [MRAM_TAG_W-1:0] tag_migrate(input logic buffer);
    return {3'b101, (MRAM_TAG_W - 3)'(buffer)};
  endfunction

  // ROW HELPERS
  // A touched way becomes the youngest of its region.
  function automatic logic [NUM_WAYS-1:0][WAY_W-1:0] touch(
      input logic [NUM_WAYS-1:0][WAY_W-1:0] ages, input logic [WAY_W-1:0] way);
    logic [NUM_WAYS-1:0][WAY_W-1:0] result;
    logic way_mram;
    result   = ages;
    way_mram = way >= WAY_W'(SRAM_WAYS);
    for (int w = 0; w < NUM_WAYS; w++) begin
      if ((w >= SRAM_WAYS) == way_mram && ages[w] < ages[way]) result[w] = ages[w] + WAY_W'(1);
    end
    result[way] = '0;
    return result;
  endfunction

  function automatic mesi_e state_from_filter(input logic valid, input logic excl,
                                              input logic [NUM_CORES-1:0] holders);
    if (!valid || holders == '0) return MESI_E;
    if (excl) return MESI_M;
    return MESI_S;
  endfunction

  function automatic core_msg_t response(input rsp_op_e op, input logic [REQ_ID_W-1:0] id,
                                         input grant_e grant, input logic error);
    core_msg_t msg;
    msg = '0;
    msg.rsp_op = op;
    msg.id = id;
    msg.grant = grant;
    msg.error = error;
    return msg;
  endfunction

  function automatic core_msg_t snoop(input snp_op_e op, input logic [SNP_SLOT_W-1:0] slot,
                                      input logic [LINE_ADDR_W-1:0] line);
    core_msg_t msg;
    msg = '0;
    msg.is_snoop = 1'b1;
    msg.snp_op = op;
    msg.snp_slot = slot;
    msg.line_addr = line;
    return msg;
  endfunction

  function automatic data_source_e hit_source(input logic mram);
    return mram ? DATA_MRAM : DATA_SRAM;
  endfunction

  // Reserved operations and addresses not aligned to the size are refused.
  function automatic logic amo_illegal(input logic [3:0] op, input logic size64,
                                       input logic [2:0] offset);
    return op > 4'(AMO_CAS) || (size64 ? offset[2:0] != '0 : offset[1:0] != '0);
  endfunction

  // REPLAY
  // Source, index and snoop fields of a pass do not go back into a request.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_req_t request_of_pass(input pass_t pass);
    bank_req_t req;
    req.core = pass.core;
    req.opcode = pass.opcode;
    req.id = pass.id;
    req.addr = {pass.line, pass.offset};
    req.pc = pass.pc;
    req.amo_op = pass.amo_op;
    req.amo_size64 = pass.amo_size64;
    req.prefetch = pass.prefetch;
    req.poison = pass.poison;
    req.data = pass.data;
    return req;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
