// Handshake and conservation properties of the MRAM line BCH decoder.
`ifndef SYNTHESIS
module bt_ecc_bch_dec_checker
  import bt_pkg::*;
#(
    parameter int TAG_W = 8
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    in_valid_i,
    input logic                    in_ready_o,
    input logic [       TAG_W-1:0] in_tag_i,
    input logic [      LINE_W-1:0] in_data_i,
    input logic [MRAM_CHECK_W-1:0] in_check_i,
    input logic                    out_valid_o,
    input logic [       TAG_W-1:0] out_tag_o,
    input logic [             1:0] out_status_o,
    input logic [             1:0] out_errors_o,
    input logic                    accept,
    input logic                    clean,
    input logic                    syn_valid_q,
    input logic                    log_valid_q,
    input logic                    locate_valid_q
);

  localparam int SLOW_LATENCY = 4;
  localparam int COUNT_W = 3;

  // WORDS IN FLIGHT
  // Words accepted and not yet presented must be exactly the occupied stages, so
  // nothing is dropped, duplicated or created.
  logic [COUNT_W-1:0] outstanding_q;
  logic [COUNT_W-1:0] occupied;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + COUNT_W'(accept) - COUNT_W'(out_valid_o);
    end
  end

  assign occupied = COUNT_W'(syn_valid_q) + COUNT_W'(log_valid_q) + COUNT_W'(locate_valid_q) +
                    COUNT_W'(out_valid_o);

  a_conservation :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q == occupied);

  // HISTORY
  localparam int HELD_W = TAG_W + LINE_W + MRAM_CHECK_W;

  logic                             stalled_q;
  logic [    HELD_W-1:0]            word_q;
  logic [SLOW_LATENCY:1][TAG_W-1:0] tag_history_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stalled_q <= 1'b0;
    end else begin
      stalled_q <= in_valid_i & ~in_ready_o;
    end
  end

  always_ff @(posedge clk) begin
    word_q           <= {in_tag_i, in_data_i, in_check_i};
    tag_history_q[1] <= in_tag_i;
    for (int i = 2; i <= SLOW_LATENCY; i++) begin
      tag_history_q[i] <= tag_history_q[i-1];
    end
  end

  // INPUT HANDSHAKE
  // After a refusal a word must be offered again within two cycles, though not necessarily the
  // refused one. The decoder keeps nothing of a refused word. The MRAM read slots park a refused
  // array return in their row RAM and can offer it only from the RAM port two cycles later,
  // and they offer the lowest parked row first.
  a_input_held :
  assert property (@(posedge clk) disable iff (!rst_n) stalled_q |-> ##[0:1] in_valid_i);

  a_refused_word_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stalled_q && in_valid_i && in_tag_i == word_q[HELD_W-1-:TAG_W]
                   |-> {in_tag_i, in_data_i, in_check_i} == word_q);

  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready_o);

  a_stall_only_on_collision :
  assert property (@(posedge clk) disable iff (!rst_n) !in_ready_o |-> locate_valid_q);

  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_ready_o, out_valid_o}));

  // LATENCY
  a_clean_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
                   accept && clean |=> out_valid_o && out_tag_o == tag_history_q[1] &&
                   out_status_o == ECC_CLEAN);

  a_slow_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
                   accept && !clean |-> ##SLOW_LATENCY out_valid_o &&
                   out_tag_o == tag_history_q[SLOW_LATENCY]);

  // RESULT ENCODING
  a_status_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid_o |-> out_status_o != 2'd3 && out_errors_o <= 2'd2);

  a_errors_match_status :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid_o |-> (out_status_o == ECC_CORRECTED) == (out_errors_o != 2'd0));

endmodule

bind bt_ecc_bch_dec bt_ecc_bch_dec_checker #(
    .TAG_W(TAG_W)
) u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid_i    (in_valid_i),
    .in_ready_o    (in_ready_o),
    .in_tag_i      (in_tag_i),
    .in_data_i     (in_data_i),
    .in_check_i    (in_check_i),
    .out_valid_o   (out_valid_o),
    .out_tag_o     (out_tag_o),
    .out_status_o  (out_status_o),
    .out_errors_o  (out_errors_o),
    .accept        (accept),
    .clean         (clean),
    .syn_valid_q   (syn_valid_q),
    .log_valid_q   (log_valid_q),
    .locate_valid_q(locate_valid_q)
);
`endif
