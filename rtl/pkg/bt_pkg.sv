// Shared widths, opcodes and message types of Buttress-L2.
package bt_pkg;

  // GEOMETRY
  localparam int ADDR_W = 40;
  localparam int OFFSET_W = 6;
  localparam int LINE_ADDR_W = ADDR_W - OFFSET_W;
  localparam int LINE_BYTES = 64;
  localparam int LINE_W = 512;
  localparam int WORD_W = 64;
  localparam int WORDS_PER_LINE = LINE_W / WORD_W;
  localparam int BEAT_W = 128;
  localparam int BEATS_PER_LINE = LINE_W / BEAT_W;
  localparam int AXI_DATA_W = 256;
  localparam int AXI_BEATS_PER_LINE = LINE_W / AXI_DATA_W;

  localparam int NUM_CORES = 4;
  localparam int CORE_W = 2;
  localparam int NUM_BANKS = 4;
  localparam int BANK_W = 2;

  localparam int DEFAULT_SETS_PER_BANK = 1024;
  localparam int SET_LSB = 8;
  localparam int NUM_WAYS = 16;
  localparam int WAY_W = 4;
  localparam int SRAM_WAYS = 4;
  localparam int MRAM_WAYS = 12;
  localparam int MRAM_WAY_W = 4;
  localparam int SRAM_PAIRS = 2;

  // snoop filter: a quarter of the L2 sets, 8 ways
  localparam int SF_WAYS = 8;
  localparam int SF_WAY_W = 3;
  localparam int SF_SETS_DIVISOR = 4;

  // QUEUES AND TABLES
  localparam int MSHRS = 8;
  localparam int EVICT_ENTRIES = 8;
  localparam int AWR_ENTRIES = 16;
  localparam int REPLAY_ENTRIES = 8;
  localparam int BACKINV_ENTRIES = 4;
  localparam int MIGRATE_BUFFERS = 2;
  localparam int INPUT_QUEUE_DEPTH = 4;  // per core per bank, sets the ingress credits
  localparam int EGRESS_DEPTH = 4;  // per core per bank, ordered responses and snoops
  localparam int MRAM_WQ_ENTRIES = 16;
  localparam int MRAM_RQ_ENTRIES = 16;
  localparam int MRAM_SUBARRAYS = 4;

  // IDS
  localparam int REQ_ID_W = 6;  // core transaction ID
  localparam int PC_W = 12;
  localparam int SNP_SLOT_W = 4;  // MSHR 0-7, back-invalidation 8-11 inside one bank
  localparam int SNP_ID_W = BANK_W + SNP_SLOT_W;
  localparam int RD_ENTRY_W = 4;  // MSHR 0-7, refetch entry 8
  localparam int REFETCH_ENTRY = MSHRS;
  localparam int AXI_ID_W = BANK_W + RD_ENTRY_W;

  // ECC
  localparam int MRAM_CHECK_W = 21;  // DEC BCH over GF(2^10) plus overall parity
  localparam int MRAM_ROW_W = LINE_W + MRAM_CHECK_W;
  localparam int MRAM_WEN_W = WORDS_PER_LINE + 1;  // eight data words and the check bits

  function automatic int secded_check_w(input int data_w);
    int r;
    r = 2;
    while ((1 << (r - 1)) < (data_w + r)) r++;
    return r;
  endfunction

  // PREDICTOR
  localparam int SIG_INDEX_W = CORE_W + 8;  // {core, folded PC}
  localparam int PLACE_ENTRIES = 1 << SIG_INDEX_W;
  localparam int LOG_WEIGHT_W = 8;
  localparam int ENERGY_SUM_W = 20;
  localparam int ENERGY_WEIGHT_W = 16;  // picojoules

  // CORE REQUESTS
  typedef enum logic [3:0] {
    REQ_READ_SHARED   = 4'd0,
    REQ_READ_UNIQUE   = 4'd1,
    REQ_CLEAN_UNIQUE  = 4'd2,
    REQ_WRITE_BACK    = 4'd3,
    REQ_EVICT         = 4'd4,
    REQ_ATOMIC        = 4'd5,
    REQ_CLEAN_SHARED  = 4'd6,
    REQ_CLEAN_INVALID = 4'd7
  } req_op_e;

  typedef enum logic [3:0] {
    AMO_SWAP = 4'd0,
    AMO_ADD  = 4'd1,
    AMO_AND  = 4'd2,
    AMO_OR   = 4'd3,
    AMO_XOR  = 4'd4,
    AMO_SMIN = 4'd5,
    AMO_SMAX = 4'd6,
    AMO_UMIN = 4'd7,
    AMO_UMAX = 4'd8,
    AMO_CAS  = 4'd9
  } amo_op_e;

  // CORE RESPONSES AND SNOOPS
  typedef enum logic [1:0] {
    RSP_DATA   = 2'd0,
    RSP_ACK    = 2'd1,
    RSP_ATOMIC = 2'd2
  } rsp_op_e;

  typedef enum logic [1:0] {
    GRANT_I = 2'd0,
    GRANT_S = 2'd1,
    GRANT_E = 2'd2
  } grant_e;

  typedef enum logic [1:0] {
    SNP_SHARED  = 2'd0,
    SNP_INVALID = 2'd1,
    SNP_CLEAN   = 2'd2
  } snp_op_e;

  typedef enum logic [1:0] {
    SRSP_MISS      = 2'd0,
    SRSP_HIT_CLEAN = 2'd1,
    SRSP_HIT_DIRTY = 2'd2
  } snp_rsp_e;

  // LINE STATE
  typedef enum logic [1:0] {
    MESI_I = 2'd0,
    MESI_S = 2'd1,
    MESI_E = 2'd2,
    MESI_M = 2'd3
  } mesi_e;

  typedef struct packed {
    mesi_e      state;
    logic       dirty;
    logic       poison;
    logic       reused;
    logic       prefetch;
    logic [1:0] write_count;
    logic [1:0] frequency;
    logic       retired;
  } way_state_t;

  typedef enum logic [1:0] {
    ECC_CLEAN         = 2'd0,
    ECC_CORRECTED     = 2'd1,
    ECC_UNCORRECTABLE = 2'd2
  } ecc_status_e;

  typedef enum logic [1:0] {
    REUSE_SHORT  = 2'd0,  // hit in SRAM
    REUSE_MEDIUM = 2'd1,  // hit in MRAM
    REUSE_LONG   = 2'd2   // miss
  } reuse_e;

  // INGRESS TO BANK
  typedef struct packed {
    logic [CORE_W-1:0]   core;
    req_op_e             opcode;
    logic [REQ_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
    logic [PC_W-1:0]     pc;
    amo_op_e             amo_op;
    logic                amo_size64;
    logic                prefetch;
    logic                poison;
    logic [LINE_W-1:0]   data;
  } bank_req_t;

  typedef struct packed {
    logic [CORE_W-1:0]     core;
    logic [SNP_SLOT_W-1:0] slot;
    snp_rsp_e              resp;
    logic                  poison;
    logic [LINE_W-1:0]     data;
  } snp_rsp_t;

  // BANK TO INGRESS, one ordered stream per core
  typedef struct packed {
    logic                   is_snoop;
    rsp_op_e                rsp_op;
    logic [REQ_ID_W-1:0]    id;
    grant_e                 grant;
    logic                   poison;
    logic                   error;
    snp_op_e                snp_op;
    logic [SNP_SLOT_W-1:0]  snp_slot;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [LINE_W-1:0]      data;
  } core_msg_t;

  // CONFIGURATION SEEN BY THE BANKS
  typedef struct packed {
    logic                                  place_learned;
    logic [4:0]                            wq_threshold;
    logic [2:0]                            retry_limit;
    logic [1:0]                            migrate_threshold;
    logic [NUM_CORES-1:0][SRAM_WAYS-1:0]   sram_way_mask;
    logic [NUM_CORES-1:0][MRAM_WAYS-1:0]   mram_way_mask;
    logic                                  scrub_en;        // CTRL.scrub_en
    logic [31:0]                           scrub_interval;  // SCRUB_INTERVAL
  } bank_cfg_t;

  // EVENTS, one cycle pulses per bank
  typedef struct packed {
    logic read_hit_sram;
    logic read_hit_mram;
    logic write_hit_sram;
    logic write_hit_mram;
    logic demand_miss;
    logic write_back;
    logic mem_write;
    logic [2:0] snoop_sent;  // snoops sent this cycle, one per core
    logic back_invalidation;
    logic [2:0] mram_writes;  // MRAM line writes finished this cycle, at most one per sub-array
    logic migration;
    logic bypass;
    logic [1:0] ecc_corrected;      // errors found this cycle: row, SRAM data, MRAM data
    logic [1:0] ecc_uncorrectable;  // uncorrectable and fatal, counted as above
    logic tag_read;
    logic tag_write;
    logic sram_read;         // SRAM data-array line read
    logic sram_write;        // SRAM data-array line write, partial or whole
    logic [2:0] mram_reads;  // MRAM sub-array line reads issued this cycle, compare reads included
    logic mem_read;          // line read issued on AXI
    logic array_stall;  // P0 held by a single-port array collision with a P4 write
    logic place_stall;  // P0 held because the predictor event FIFO is full
  } bank_events_t;

  // ERROR REPORTS
  // One report per bank per cycle, in the ERR_INFO encoding of the error log.
  typedef enum logic [1:0] {
    ERR_CORRECTED     = 2'd0,
    ERR_UNCORRECTABLE = 2'd1,
    ERR_FATAL         = 2'd2
  } err_type_e;

  typedef enum logic [2:0] {
    ERR_STORE_TAG         = 3'd0,
    ERR_STORE_SNOOP       = 3'd1,
    ERR_STORE_SRAM_DATA   = 3'd2,
    ERR_STORE_MRAM_DATA   = 3'd3,
    ERR_STORE_TAG_SHADOW  = 3'd4
  } err_store_e;

  typedef struct packed {
    logic                   valid;
    err_type_e              kind;
    err_store_e             store;
    logic [WAY_W-1:0]       way;
    logic [LINE_ADDR_W-1:0] line;
    logic [15:0]            syndrome;
  } err_report_t;

  // PLACEMENT
  typedef struct packed {
    logic [SIG_INDEX_W-1:0] sig_index;
    logic                   eviction;  // 0: demand access, 1: line left the L2
    logic                   is_write;
    reuse_e                 reuse;
    logic                   reused;  // eviction only
  } place_event_t;

  typedef struct packed {
    logic valid;  // trained at least once, else the static rule applies
    logic mram;  // MRAM log weight is the larger
    logic dead;  // dead counter saturated
  } place_decision_t;

  // PREDICTOR CONFIGURATION, from the registers
  typedef struct packed {
    logic [7:0]                   window;
    logic [7:0]                   inc_ro;
    logic [7:0]                   inc_wo;
    logic [7:0]                   inc_rw;
    logic [ENERGY_WEIGHT_W-1:0]   e_sram_rd;
    logic [ENERGY_WEIGHT_W-1:0]   e_sram_wr;
    logic [ENERGY_WEIGHT_W-1:0]   e_mram_rd;
    logic [ENERGY_WEIGHT_W-1:0]   e_mram_wr;
    logic [ENERGY_WEIGHT_W-1:0]   e_tag_rd;
    logic [ENERGY_WEIGHT_W-1:0]   e_tag_wr;
    logic [ENERGY_WEIGHT_W-1:0]   e_mem_rd;
    logic [ENERGY_WEIGHT_W-1:0]   e_mem_wr;
    logic [SIG_INDEX_W-1:0]       debug_index;  // PRED_INDEX
  } place_cfg_t;

  // POWER CONFIGURATION, from the registers
  typedef struct packed {
    logic                              clock_gate_en;
    logic [15:0]                       gate_idle;
    logic [NUM_BANKS*SRAM_PAIRS-1:0]   pair_gate;
  } pwr_cfg_t;

  // MAINTENANCE
  typedef enum logic [2:0] {
    MAINT_CLEAN_SET_WAY       = 3'd0,
    MAINT_CLEAN_INV_SET_WAY   = 3'd1,
    MAINT_CLEAN_ADDR          = 3'd2,
    MAINT_CLEAN_INV_ADDR      = 3'd3,
    MAINT_INVALIDATE_SET_WAY  = 3'd4
  } maint_op_e;

  // a MAINT_CMD write with start set, from the registers
  typedef struct packed {
    logic                start;  // one-cycle pulse
    maint_op_e           op;
    logic                flush_all;
    logic [ADDR_W-1:0]   addr;   // by address: the byte address
    logic [BANK_W-1:0]   bank;   // by set/way: MAINT_ADDR_HI[9:8]
    logic [9:0]          set;    // by set/way: MAINT_ADDR_LO[9:0]
    logic [WAY_W-1:0]    way;    // by set/way: MAINT_ADDR_LO[19:16]
  } maint_cmd_t;

  // BANK HASH
  // Fold every 2-bit group above the line offset into addr[7:6], so that power-of-two
  // strides from 128 B to 64 KB spread over all four banks.
  function automatic logic [BANK_W-1:0] bank_fold(input logic [ADDR_W-1:SET_LSB] upper);
    logic [BANK_W-1:0] fold;
    fold = '0;
    for (int i = SET_LSB; i < ADDR_W; i += BANK_W) fold ^= upper[i+:BANK_W];
    return fold;
  endfunction

  function automatic logic [BANK_W-1:0] bank_of(input logic [ADDR_W-1:0] addr);
    return addr[OFFSET_W+:BANK_W] ^ bank_fold(addr[ADDR_W-1:SET_LSB]);
  endfunction

  // line address from the bits kept above the bank, with the bank it lives in
  function automatic logic [LINE_ADDR_W-1:0] line_of(input logic [ADDR_W-1:SET_LSB] upper,
                                                     input logic [BANK_W-1:0] bank);
    return {upper, bank ^ bank_fold(upper)};
  endfunction

endpackage
