// P1 address matches of a pass against the bank's tables, and the ways held in the P3 set.
module bt_bank_match
  import bt_pkg::*;
  import bt_bank_pkg::*;
#(
    parameter int SETS = 1024,
    localparam int SET_W = $clog2(SETS),
    localparam int SF_SET_W = SET_W - 2
) (
    // Passes arrive whole, and only their line, source and index are compared.
    /* verilator lint_off UNUSEDSIGNAL */
    input pass_t p1_pass,
    input pass_t p3_pass,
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

    output match_t                p1_match,
    output logic   [NUM_WAYS-1:0] way_held,
    output logic   [ SF_WAYS-1:0] sf_held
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
  end

  // HELD WAYS OF THE P3 SET
  // Ways and filter entries named by an MSHR of this set are never victims.
  always_comb begin
    way_held = '0;
    sf_held  = '0;
    for (int m = 0; m < MSHRS; m++) begin
      if (mshr[m].valid && mshr[m].hold_way
          && mshr[m].line[2+:SET_W] == p3_pass.line[2+:SET_W]) begin
        way_held[mshr[m].way] = 1'b1;
      end
      if (mshr[m].valid && mshr[m].hold_sf
          && mshr[m].line[2+:SF_SET_W] == p3_pass.line[2+:SF_SET_W]) begin
        sf_held[mshr[m].sf_way] = 1'b1;
      end
    end
  end

endmodule
