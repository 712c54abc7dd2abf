// P1 address matches of a pass against the bank's tables, and the P2 way compares registered for P3.
module bt_bank_match
  import bt_pkg::*;
  import bt_bank_pkg::*;
#(
    parameter int SETS = 1024,
    localparam int SET_W = $clog2(SETS),
    localparam int TAG_W = LINE_ADDR_W - 2 - SET_W,
    localparam int SF_SET_W = SET_W - 2
) (
    input logic clk,
    input logic [BANK_W-1:0] bank_id,  // constant, tied off in bt_l2

    // Passes arrive whole, and only their line, source and index are compared.
    /* verilator lint_off UNUSEDSIGNAL */
    input pass_t p1_pass,
    input pass_t p2_pass,
    /* verilator lint_on UNUSEDSIGNAL */

    // P2 row
    input logic       [NUM_WAYS-1:0][TAG_W-1:0] lookup_tag,
    input logic       [NUM_WAYS-1:0]            lookup_valid,
    input way_state_t [NUM_WAYS-1:0]            lookup_state,
    input logic       [NUM_WAYS-1:0][WAY_W-1:0] lookup_age,
    // Only the way masks are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input bank_cfg_t                            cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // tables
    input mshr_t    [          MSHRS-1:0]                  mshr,
    input logic     [  EVICT_ENTRIES-1:0]                  evict_valid,
    input logic     [  EVICT_ENTRIES-1:0][LINE_ADDR_W-1:0] evict_line,
    input logic     [  EVICT_ENTRIES-1:0][WRITE_SEQ_W-1:0] evict_seq,
    input logic     [    AWR_ENTRIES-1:0]                  await_valid,
    input logic     [    AWR_ENTRIES-1:0][LINE_ADDR_W-1:0] await_line,
    input logic     [    AWR_ENTRIES-1:0][WRITE_SEQ_W-1:0] await_seq,
    input backinv_t [BACKINV_ENTRIES-1:0]                  backinv,
    input logic     [ REPLAY_ENTRIES-1:0]                  replay_valid,
    input logic     [ REPLAY_ENTRIES-1:0][LINE_ADDR_W-1:0] replay_line,
    input logic     [ REPLAY_ENTRIES-1:0]                  replay_step_wait,

    // migration buffers, looked up with the P1 line and the P2 set
    input logic [MIGRATE_BUFFERS-1:0] migrate_line,
    input logic [MIGRATE_BUFFERS-1:0] migrate_set,
    input logic                       migrate_data,
    input logic [    SIG_INDEX_W-1:0] migrate_sig,
    input logic [       NUM_WAYS-1:0] migrate_ways,

    output match_t p1_match,

    // P2 filter entries held by MSHRs of the set, for the filter victim
    output logic [SF_WAYS-1:0] sf_held,

    // P3 registers
    output logic               [NUM_WAYS-1:0] way_match,
    output logic               [   WAY_W-1:0] match_way,
    output logic               [NUM_WAYS-1:0] way_held,
    output logic               [NUM_WAYS-1:0] way_busy,     // named by a swap of the set
    output logic               [NUM_WAYS-1:0] way_backinv,  // line under back-invalidation
    output victim_candidates_t                candidates,
    output logic                step_busy,    // a table holds the line of a set/way step
    output logic                scrub_found,  // the scrub pass has a valid way to read
    output logic [   WAY_W-1:0] scrub_way,

    // P4 copy for the scrub position
    output logic             p4_scrub_found,
    output logic [WAY_W-1:0] p4_scrub_way
);

  // P1 MATCHES
  always_comb begin
    p1_match = '0;
    for (int m = 0; m < MSHRS; m++) begin
      p1_match.mshr[m] = mshr[m].valid && mshr[m].line == p1_pass.line;
    end
    for (int e = 0; e < EVICT_ENTRIES; e++) begin
      if (evict_valid[e] && evict_line[e] == p1_pass.line) begin
        p1_match.write = 1'b1;
        p1_match.write_seq = evict_seq[e];
      end
    end
    for (int a = 0; a < AWR_ENTRIES; a++) begin
      if (await_valid[a] && await_line[a] == p1_pass.line && !p1_match.write) begin
        p1_match.write = 1'b1;
        p1_match.write_seq = await_seq[a];
      end
    end
    for (int b = 0; b < BACKINV_ENTRIES; b++) begin
      p1_match.backinv[b] = backinv[b].valid && backinv[b].line == p1_pass.line;
    end
    for (int i = 0; i < REPLAY_ENTRIES; i++) begin
      p1_match.replay[i] = replay_valid[i] && replay_line[i] == p1_pass.line
          && !(p1_pass.source == SOURCE_REPLAY && p1_pass.index == 4'(i));
    end
    p1_match.migrate_line = migrate_line;
    p1_match.migrate_set  = migrate_set;
    p1_match.migrate_data = migrate_data;
    p1_match.migrate_sig  = migrate_sig;
  end

  // P2 COMPARES
  // Only passes of other sets can change the tables between P2 and P3, so the held vectors
  // stay exact, and releases from P2 on are caught by the blocker compare at P4.
  logic [SET_W-1:0] set;
  logic [TAG_W-1:0] line_tag;
  logic [WAY_W-1:0] step_way;
  logic [LINE_ADDR_W-1:0] step_line;
  logic by_address;
  logic is_scrub;
  logic [WAY_W-1:0] line_way;
  logic d_scrub_found;
  logic [WAY_W-1:0] d_scrub_way;
  logic [NUM_WAYS-1:0] d_way_match;
  logic [WAY_W-1:0] d_match_way;
  logic [NUM_WAYS-1:0] d_way_held;
  logic [NUM_WAYS-1:0] d_way_backinv;
  logic d_step_busy;
  victim_candidates_t d_candidates;

  assign set = p2_pass.line[2+:SET_W];
  assign line_tag = p2_pass.line[LINE_ADDR_W-1-:TAG_W];
  assign step_way = p2_pass.index[WAY_W-1:0];
  assign by_address = p2_pass.step_op == MAINT_CLEAN_ADDR || p2_pass.step_op == MAINT_CLEAN_INV_ADDR;
  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      d_way_match[w] = lookup_valid[w] && lookup_tag[w] == line_tag;
    end
    d_match_way = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) if (d_way_match[w]) d_match_way = WAY_W'(w);
  end

  always_comb begin
    // A patrol scrub reads the first valid way from its position, and a scrub after a demand
    // read only the way that still holds the line.
    d_scrub_found = 1'b0;
    d_scrub_way   = step_way;
    if (p2_pass.scrub_exact) begin
      d_scrub_found = d_way_match[step_way];
    end else begin
      for (int w = NUM_WAYS - 1; w >= 0; w--) begin
        if (lookup_valid[w] && WAY_W'(w) >= step_way) begin
          d_scrub_found = 1'b1;
          d_scrub_way   = WAY_W'(w);
        end
      end
    end

  end

  assign is_scrub = p2_pass.source == SOURCE_SCRUB;
  assign line_way = is_scrub ? d_scrub_way : step_way;
  assign step_line = by_address ? p2_pass.line : line_of(
      {lookup_tag[line_way], set}, bank_id
  );

  always_comb begin

    // Ways and filter entries named by an MSHR of this set are never victims.
    d_way_held = '0;
    sf_held    = '0;
    for (int m = 0; m < MSHRS; m++) begin
      if (mshr[m].valid && mshr[m].hold_way && mshr[m].line[2+:SET_W] == set) begin
        d_way_held[mshr[m].way] = 1'b1;
      end
      if (mshr[m].valid && mshr[m].hold_sf
          && mshr[m].line[2+:SF_SET_W] == p2_pass.line[2+:SF_SET_W]) begin
        sf_held[mshr[m].sf_way] = 1'b1;
      end
    end

    for (int w = 0; w < NUM_WAYS; w++) begin
      d_way_backinv[w] = 1'b0;
      for (int b = 0; b < BACKINV_ENTRIES; b++) begin
        if (backinv[b].valid && lookup_valid[w]
            && backinv[b].line[LINE_ADDR_W-1:2] == {lookup_tag[w], set}) begin
          d_way_backinv[w] = 1'b1;
        end
      end
    end

    d_step_busy = by_address ? (d_way_held & d_way_match) != '0
        : d_way_held[line_way] || migrate_ways[line_way];
    for (int m = 0; m < MSHRS; m++) begin
      if (mshr[m].valid && mshr[m].line == step_line) d_step_busy = 1'b1;
    end
    for (int e = 0; e < EVICT_ENTRIES; e++) begin
      if (evict_valid[e] && evict_line[e] == step_line) d_step_busy = 1'b1;
    end
    for (int a = 0; a < AWR_ENTRIES; a++) begin
      if (await_valid[a] && await_line[a] == step_line) d_step_busy = 1'b1;
    end
    for (int b = 0; b < BACKINV_ENTRIES; b++) begin
      if (backinv[b].valid && backinv[b].line == step_line) d_step_busy = 1'b1;
    end
    for (int i = 0; i < REPLAY_ENTRIES; i++) begin
      if (replay_valid[i] && !replay_step_wait[i] && replay_line[i] == step_line) d_step_busy = 1'b1;
    end
  end

  // VICTIM CANDIDATES
  // Victim choice searches the ways here, so P3 only picks the region and compares two
  // registered pair winners. The row and the held vectors cannot change between P2 and P3.
  bt_bank_candidates u_candidates (
      .core       (p2_pass.core),
      .cfg        (cfg),
      .state      (lookup_state),
      .age        (lookup_age),
      .way_valid  (lookup_valid),
      .way_held   (d_way_held | migrate_ways),
      .way_backinv(d_way_backinv),
      .candidates (d_candidates)
  );

  always_ff @(posedge clk) begin
    way_match <= d_way_match;
    match_way <= d_match_way;
    way_held <= d_way_held;
    way_busy <= migrate_ways;
    way_backinv <= d_way_backinv;
    candidates <= d_candidates;
    step_busy <= d_step_busy;
    scrub_found <= d_scrub_found;
    scrub_way <= d_scrub_way;
    p4_scrub_found <= scrub_found;
    p4_scrub_way <= scrub_way;
  end

endmodule
