// P1-P5 stage registers of the bank pipeline, with the P2 atomic ALU and the delayed matches and releases.
module bt_bank_stages
  import bt_pkg::*;
  import bt_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input stage_t p0,
    input match_t p1_match,
    input release_t releases,
    input logic [LINE_W-1:0] migrate_data,  // P1 line from a migration buffer

    output stage_t                p1,
    output stage_t                p2,
    output stage_t                p3,
    output stage_t                p4,
    output stage_t                p5,
    output match_t                p3_match,
    output logic     [WORD_W-1:0] p3_amo_old,
    output release_t              p4_released
);

  // P2 ATOMIC ALU
  // An atomic completion carries its line in the pass data, and P3 sees the result in its place.
  logic [LINE_W-1:0] amo_line;
  logic [WORD_W-1:0] amo_old;
  logic p2_atomic;

  bt_maint_atomic u_atomic (
      .line     (p2.pass.data),
      .offset   (p2.pass.offset[OFFSET_W-1:2]),
      .op       (p2.pass.amo_op),
      .size64   (p2.pass.amo_size64),
      .operand  (p2.pass.operand),
      .new_line (amo_line),
      .old_value(amo_old)
  );

  assign p2_atomic = p2.pass.source == SOURCE_MSHR && p2.pass.opcode == REQ_ATOMIC;

  // A ReadShared may be answered from a migration buffer, which can be released and taken
  // again before the pass reaches P4, so the line is copied into the pass here.
  logic p1_forward;

  assign p1_forward = p1_match.migrate_data && p1.pass.opcode == REQ_READ_SHARED
      && (p1.pass.source == SOURCE_CORE || p1.pass.source == SOURCE_REPLAY);

  // PIPELINE ADVANCE
  // P1-P5 never stall, so each stage register simply follows the one before it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1 <= '0;
      p2 <= '0;
      p3 <= '0;
      p4 <= '0;
      p5 <= '0;
    end else begin
      p1 <= p0;
      p2 <= p1;
      if (p1_forward) p2.pass.data <= migrate_data;
      p3 <= p2;
      if (p2_atomic) p3.pass.data <= amo_line;
      p4 <= p3;
      p5 <= p4;
    end
  end

  // MATCHES AND RELEASES
  // A release is remembered from the cycle it happens until the pass reaches P4.
  match_t   p2_match;
  release_t p2_released;
  release_t p3_released;

  always_ff @(posedge clk) begin
    p2_match <= p1_match;
    p3_match <= p2_match;
    p3_amo_old <= amo_old;
    p2_released <= releases;
    p3_released <= p2_released | releases;
    p4_released <= p3_released | releases;
  end

endmodule
