// Migration engine of one bank and its ports towards the pipeline stages.
module bt_bank_migrate
  import bt_pkg::*;
  import bt_bank_pkg::*;
  import bt_migrate_pkg::*;
#(
    parameter  int SETS  = 1024,
    localparam int SET_W = $clog2(SETS),
    localparam int TAG_W = LINE_ADDR_W - 2 - SET_W,
    localparam int KEY_W = LINE_ADDR_W - 2
) (
    input logic clk,
    input logic rst_n,
    input logic [BANK_W-1:0] bank_id,  // constant, tied off in bt_l2

    // MRAM controller
    input logic                         over_threshold,
    input logic                         mram_rsp_valid,
    input logic        [MRAM_TAG_W-1:0] mram_rsp_tag,
    input logic        [    LINE_W-1:0] mram_rsp_data,
    input ecc_status_e                  mram_rsp_status,

    // step offered to P0
    output logic                            step_valid,
    output migrate_step_t                   step,
    output logic          [LINE_ADDR_W-1:0] step_line,
    output logic          [     CORE_W-1:0] step_core,
    output logic          [     LINE_W-1:0] step_data,
    input  logic                            step_take,

    // P1 lookup of the line
    // Lines arrive whole, and only the bits above the bank bits are compared.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [    LINE_ADDR_W-1:0] p1_line,
    input  logic [    LINE_ADDR_W-1:0] p2_line,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [MIGRATE_BUFFERS-1:0] lookup_line,
    output logic [MIGRATE_BUFFERS-1:0] lookup_set,
    output logic                       lookup_data_valid,
    output logic [         LINE_W-1:0] lookup_data,
    output logic [    SIG_INDEX_W-1:0] lookup_sig,

    // P2 ways named by a swap of the set, and every line in a buffer
    output logic [         NUM_WAYS-1:0]            busy_ways,
    output logic [2*MIGRATE_BUFFERS-1:0]            key_valid,
    output logic [2*MIGRATE_BUFFERS-1:0][KEY_W-1:0] key,
    output logic                                    room,       // a buffer for a P3 demotion

    // P4 pass and its request
    // Passes arrive whole, and only their line, core, source and buffer are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  pass_t                     p4_pass,
    input  migrate_req_t              p4_request,
    output logic         [LINE_W-1:0] cold_data,   // partner line of the P4 swap commit

    // P5 pass with the SRAM line it read in P4, its result and its request
    input pass_t                     p5_pass,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      p5_commit,
    input migrate_req_t              p5_request,
    input logic         [       1:0] p5_result,
    input logic         [LINE_W-1:0] sram_line,
    input logic                      sram_uncorrectable,
    output logic                     demote_dropped,  // a committed demotion dropped its line

    // status
    output logic [MIGRATE_BUFFERS-1:0]            freed,
    output logic                                  idle,
    output logic                                  migration,
    output logic [      SRAM_WAYS-1:0]            sram_named,
    output logic [MIGRATE_BUFFERS-1:0]            hot_valid,
    output logic [MIGRATE_BUFFERS-1:0]            cold_valid,
    output logic [MIGRATE_BUFFERS-1:0][KEY_W-1:0] cold_key
);

  bt_migrate_if #(
      .SET_W(SET_W),
      .TAG_W(TAG_W)
  ) mig_if ();

  bt_migrate #(
      .SETS(SETS)
  ) u_engine (
      .clk   (clk),
      .rst_n (rst_n),
      .mig_if(mig_if.engine)
  );

  assign mig_if.over_threshold = over_threshold;

  // MRAM LINE
  // The engine's response is the MRAM read of a swap's hot line.
  assign mig_if.rsp_valid = mram_rsp_valid && mram_rsp_tag[MRAM_TAG_EVICT]
      && mram_rsp_tag[MRAM_TAG_MIGRATE];
  assign mig_if.rsp_buffer = mram_rsp_tag[0];
  assign mig_if.rsp_data = mram_rsp_data;
  assign mig_if.rsp_error = mram_rsp_status == ECC_UNCORRECTABLE;

  // STEP
  // A swap step names the hot line and a demotion step its cold line.
  always_comb begin
    step.kind = mig_if.step_kind;
    step.buffer = mig_if.step_buffer;
    step.mram_way = mig_if.step_mram_way;
    step.sram_way = mig_if.step_sram_way;
    step.cold_valid = mig_if.step_cold_valid;
    step.cold_line = line_of({mig_if.step_cold_tag, mig_if.step_set}, bank_id);
    step.cold_sig = mig_if.step_cold_sig;
    step.cold_state = mig_if.step_cold_state;
    if (mig_if.step_kind == 2'(STEP_READ) || mig_if.step_kind == 2'(STEP_SWAP)) begin
      step_line = line_of({mig_if.step_hot_tag, mig_if.step_set}, bank_id);
    end else begin
      step_line = step.cold_line;
    end
  end

  assign step_valid = mig_if.step_valid;
  assign step_core = mig_if.step_core;
  assign step_data = mig_if.step_data;
  assign mig_if.step_ready = step_take;

  // POISONED DEMOTIONS
  // A demoted line with its poison bit is never answered from its buffer, whose copy carries
  // no poison, so a read of it waits for the commit. The engine takes the lowest free buffer.
  logic [MIGRATE_BUFFERS-1:0] poisoned;
  logic [$clog2(MIGRATE_BUFFERS)-1:0] next_buffer;

  always_comb begin
    next_buffer = '0;
    for (int b = MIGRATE_BUFFERS - 1; b >= 0; b--) begin
      if (!mig_if.buffer_valid[b]) next_buffer = ($clog2(MIGRATE_BUFFERS))'(b);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poisoned <= '0;
    end else if (mig_if.req_valid && mig_if.req_ready) begin
      poisoned[next_buffer] <= mig_if.req_demote && mig_if.req_cold_state.poison;
    end
  end

  // LOOKUPS
  // P3 subtracts the requests in P4 and P5, which the engine has not yet taken, from the
  // registered free count.
  assign mig_if.lookup_key = p1_line[LINE_ADDR_W-1:2];
  assign lookup_line = mig_if.lookup_line;
  assign lookup_set = mig_if.lookup_set;
  assign lookup_data_valid = mig_if.lookup_data_valid && (mig_if.lookup_line & poisoned) == '0;
  assign lookup_data = mig_if.lookup_data;
  assign lookup_sig = mig_if.lookup_sig;
  assign mig_if.busy_set = p2_line[2+:SET_W];
  assign busy_ways = mig_if.busy_ways;
  assign room = 2'(mig_if.free_count)
      > 2'(p4_pass.valid && p4_request.valid) + 2'(p5_pass.valid && p5_request.valid);

  always_comb begin
    for (int b = 0; b < MIGRATE_BUFFERS; b++) begin
      key_valid[b] = mig_if.hot_valid[b];
      key[b] = mig_if.hot_key[b];
      key_valid[MIGRATE_BUFFERS+b] = mig_if.cold_valid[b];
      key[MIGRATE_BUFFERS+b] = mig_if.cold_key[b];
    end
  end

  // P5 RESULTS AND REQUESTS
  // Every step result and every request reaches the engine from P5, where the SRAM line read
  // in P4 and its SECDED flags are known, so at most one of each arrives in a cycle. A clean
  // demoted line whose data turned out uncorrectable is dropped, as its eviction would have
  // dropped it, and a dirty one goes with its poison bit set.
  logic demote_drop;

  assign demote_drop = p5_request.demote && sram_uncorrectable && !p5_request.cold_state.dirty;
  assign demote_dropped = p5_pass.valid && p5_commit && p5_request.valid && demote_drop;

  always_comb begin
    mig_if.done_valid = p5_pass.valid && p5_pass.source == SOURCE_MIGRATE;
    mig_if.done_buffer = p5_pass.migrate.buffer;
    mig_if.done_result = p5_result;
    mig_if.done_data = sram_line;
    mig_if.done_error = sram_uncorrectable;

    mig_if.req_valid = p5_pass.valid && p5_commit && p5_request.valid && !demote_drop;
    mig_if.req_demote = p5_request.demote;
    mig_if.req_set = p5_pass.line[2+:SET_W];
    mig_if.req_core = p5_pass.core;
    mig_if.req_mram_way = p5_request.mram_way;
    mig_if.req_sram_way = p5_request.sram_way;
    mig_if.req_hot_tag = p5_pass.line[LINE_ADDR_W-1-:TAG_W];
    mig_if.req_cold_valid = p5_request.cold_valid;
    mig_if.req_cold_tag = p5_request.cold_line[LINE_ADDR_W-1-:TAG_W];
    mig_if.req_cold_sig = p5_request.cold_sig;
    mig_if.req_cold_state = p5_request.cold_state;
    mig_if.req_cold_state.poison = p5_request.cold_state.poison
        || (p5_request.demote && sram_uncorrectable);
    mig_if.req_cold_data = sram_line;
  end

  assign cold_data = mig_if.cold_data[p4_pass.migrate.buffer];

  // STATUS
  assign freed = mig_if.released;
  assign idle = mig_if.idle;
  assign migration = mig_if.migration;
  assign sram_named = mig_if.sram_named;
  assign hot_valid = mig_if.hot_valid;
  assign cold_valid = mig_if.cold_valid;
  assign cold_key = mig_if.cold_key;

endmodule
