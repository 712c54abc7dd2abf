// Snoop-filter rules of one P3 decision in bt_bank_decide: no two cores get a line in E or M.
module bt_bank_decide_formal
  import bt_pkg::*;
  import bt_bank_pkg::*;
#(
    parameter int SETS = 16,
    localparam int SF_SET_W = $clog2(SETS) - 2,
    localparam int SF_TAG_W = LINE_ADDR_W - 2 - SF_SET_W
) (
    input pass_t                                        pass,
    input logic                                         commit,
    input mshr_t                                        current,
    input logic          [  SF_WAYS-1:0]                sf_valid,
    input logic          [  SF_WAYS-1:0]                sf_exclusive,
    input logic          [  SF_WAYS-1:0][NUM_CORES-1:0] sf_presence,
    input logic          [  SF_WAYS-1:0][ SF_TAG_W-1:0] sf_tag,
    input logic                                         sf_hit,
    input logic          [ SF_WAY_W-1:0]                sf_hit_way,
    input logic                                         sf_free_found,
    input logic          [ SF_WAY_W-1:0]                sf_free_way,
    input logic          [  SF_WAYS-1:0]                new_sf_valid,
    input logic          [  SF_WAYS-1:0]                new_sf_exclusive,
    input logic          [  SF_WAYS-1:0][NUM_CORES-1:0] new_sf_presence,
    input logic          [  SF_WAYS-1:0][ SF_TAG_W-1:0] new_sf_tag,
    input egress_alloc_t [NUM_CORES-1:0]                egress_first,
    input egress_alloc_t [NUM_CORES-1:0]                egress_second
);

  logic [SF_TAG_W-1:0] line_tag;
  logic [ SF_WAYS-1:0] line_match;

  assign line_tag = pass.line[LINE_ADDR_W-1-:SF_TAG_W];

  always_comb begin
    for (int w = 0; w < SF_WAYS; w++) line_match[w] = sf_valid[w] && sf_tag[w] == line_tag;
  end

  // FILTER ROW CONTRACT
  // The row comes from bt_snoopf as written by an earlier pass, so it already keeps the rules
  // below. The P2 compare names the way that holds the line, and a free way is invalid.
  always_comb begin
    assume (sf_hit == (line_match != '0) && (!sf_hit || line_match[sf_hit_way]));
    assume (!sf_free_found || !sf_valid[sf_free_way]);
    for (int w = 0; w < SF_WAYS; w++) begin
      assume (!sf_valid[w] || !sf_exclusive[w] || $countones(sf_presence[w]) <= 1);
      for (int v = 0; v < SF_WAYS; v++) begin
        assume (v == w || !sf_valid[w] || !sf_valid[v] || sf_tag[w] != sf_tag[v]);
      end
    end
  end

  // MSHR CONTRACT
  // A completion or snoop-response pass names a live MSHR of its requester. Only ReadShared
  // and prefetch targets merge, so a ReadUnique or CleanUnique entry serves its requester
  // alone. An entry that holds a filter way finds its line there, and so does one that will
  // answer a core, because its request found the line listed or listed it, and the line is
  // locked against other requests while the entry lives. An MSHR pass comes after every snoop
  // of its entry has been answered, so no other core holds the line exclusively, and none
  // holds it at all for a ReadUnique or CleanUnique.
  logic completion;
  logic answers;

  assign completion = pass.valid && (pass.source == SOURCE_MSHR || pass.source == SOURCE_SNOOP_RSP);
  assign answers = (current.opcode == REQ_READ_SHARED || current.opcode == REQ_READ_UNIQUE
                    || current.opcode == REQ_CLEAN_UNIQUE)
      && ((current.target & ~current.target_prefetch) != '0 || current.opcode == REQ_CLEAN_UNIQUE);

  always_comb begin
    if (completion) begin
      assume (current.valid && pass.core == current.core);
      assume (!(current.opcode == REQ_READ_UNIQUE || current.opcode == REQ_CLEAN_UNIQUE)
              || (current.target == NUM_CORES'(1) << current.core && current.target_prefetch == '0));
      assume (!current.hold_sf || (sf_hit && sf_hit_way == current.sf_way));
      assume (!answers || sf_hit);
      assume (current.phase inside {MSHR_SNOOP, MSHR_READ, MSHR_FETCH, MSHR_READY, MSHR_DRAIN,
                                    MSHR_ACK});
    end
    if (completion && pass.source == SOURCE_MSHR && sf_hit) begin
      assume (!sf_exclusive[sf_hit_way]
              || (sf_presence[sf_hit_way] & ~(NUM_CORES'(1) << current.core)) == '0);
      assume (!(current.opcode == REQ_READ_UNIQUE || current.opcode == REQ_CLEAN_UNIQUE)
              || (sf_presence[sf_hit_way] & ~(NUM_CORES'(1) << current.core)) == '0);
    end
  end

  // PROPERTIES
  // The written row lists every line once and gives an exclusive entry one holder at most. A
  // response that grants E names the only holder of an exclusive entry, and one that grants S
  // finds no other core holding the line exclusively.
  always_comb begin
    for (int w = 0; w < SF_WAYS; w++) begin
      assert (!new_sf_valid[w] || !new_sf_exclusive[w] || $countones(new_sf_presence[w]) <= 1);
      for (int v = 0; v < SF_WAYS; v++) begin
        assert (v == w || !new_sf_valid[w] || !new_sf_valid[v] || new_sf_tag[w] != new_sf_tag[v]);
      end
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      logic granted_e;
      logic granted_s;
      logic listed_alone;
      logic other_exclusive;
      granted_e = 1'b0;
      granted_s = 1'b0;
      for (int k = 0; k < 2; k++) begin
        egress_alloc_t alloc;
        alloc = k == 0 ? egress_first[c] : egress_second[c];
        if (alloc.valid && !alloc.msg.is_snoop) begin
          granted_e |= alloc.msg.grant == GRANT_E;
          granted_s |= alloc.msg.grant == GRANT_S;
        end
      end
      listed_alone = 1'b0;
      other_exclusive = 1'b0;
      for (int w = 0; w < SF_WAYS; w++) begin
        if (new_sf_valid[w] && new_sf_tag[w] == line_tag) begin
          listed_alone |= new_sf_exclusive[w] && new_sf_presence[w] == NUM_CORES'(1) << c;
          other_exclusive |= new_sf_exclusive[w]
              && (new_sf_presence[w] & ~(NUM_CORES'(1) << c)) != '0;
        end
      end
      assert (!commit || !granted_e || listed_alone);
      assert (!commit || !granted_s || !other_exclusive);
    end
  end

endmodule

bind bt_bank_decide bt_bank_decide_formal #(.SETS(SETS)) u_formal (.*);
