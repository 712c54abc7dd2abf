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
  localparam int MRAM_TAG_W = 5;  // {eviction, core, slot} or {eviction, index}
  localparam int EVENT_FIFO_DEPTH = 16;
  localparam int SNOOP_FIFO_DEPTH = 2;
  localparam int BACKINV_SLOT_BASE = MSHRS;

  // PASS SOURCES
  typedef enum logic [1:0] {
    SOURCE_SNOOP_RSP = 2'd0,
    SOURCE_MSHR      = 2'd1,
    SOURCE_REPLAY    = 2'd2,
    SOURCE_CORE      = 2'd3
  } source_e;

  typedef struct packed {
    logic                   valid;
    source_e                source;
    logic [3:0]             index;       // MSHR, replay entry or snoop slot
    logic [CORE_W-1:0]      core;
    req_op_e                opcode;
    logic [REQ_ID_W-1:0]    id;
    logic [LINE_ADDR_W-1:0] line;
    logic [OFFSET_W-1:0]    offset;
    logic [PC_W-1:0]        pc;
    amo_op_e                amo_op;
    logic                   amo_size64;
    logic                   prefetch;
    snp_rsp_e               snoop_rsp;
    logic                   poison;
    logic [LINE_W-1:0]      data;
  } pass_t;

  // WAITS
  typedef enum logic [2:0] {
    BLOCK_NONE        = 3'd0,
    BLOCK_MSHR        = 3'd1,
    BLOCK_WRITE       = 3'd2,
    BLOCK_BACKINV     = 3'd3,
    BLOCK_REPLAY      = 3'd4,
    BLOCK_ANY_MSHR    = 3'd5,
    BLOCK_ANY_EVICT   = 3'd6,
    BLOCK_ANY_BACKINV = 3'd7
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
  } release_t;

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
      BLOCK_ANY_EVICT: return events.evict;
      BLOCK_ANY_BACKINV: return |events.backinv;
      default: return 1'b0;
    endcase
  endfunction

  // MSHRS
  typedef enum logic [2:0] {
    MSHR_SNOOP = 3'd0,  // snoop responses outstanding
    MSHR_READ  = 3'd1,  // memory read not yet issued
    MSHR_FETCH = 3'd2,  // memory read issued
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
    logic has_data;
    logic poison;
    logic write_wait;
    logic [WRITE_SEQ_W-1:0] write_seq;
  } mshr_t;

  typedef enum logic [2:0] {
    MSHR_CMD_NONE       = 3'd0,
    MSHR_CMD_ALLOC      = 3'd1,
    MSHR_CMD_FREE       = 3'd2,
    MSHR_CMD_MERGE      = 3'd3,
    MSHR_CMD_SNOOP_DONE = 3'd4,
    MSHR_CMD_PHASE      = 3'd5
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
  } mshr_cmd_t;

  // EGRESS
  typedef enum logic [1:0] {
    DATA_NONE = 2'd0,  // message carries no data or data is in the pass
    DATA_SRAM = 2'd1,  // decoded SRAM line arriving in P4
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
  } backinv_t;

endpackage
