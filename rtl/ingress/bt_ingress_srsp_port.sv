// One core snoop-response port: beat collection and a two-entry queue with the target bank.
module bt_ingress_srsp_port
  import bt_pkg::*;
#(
    parameter int CORE = 0
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            enable,       // out of reset and every bank ready
    input  logic                            srsp_valid,
    output logic                            srsp_ready,
    input  logic     [        SNP_ID_W-1:0] srsp_id,
    input  logic     [$bits(snp_rsp_e)-1:0] srsp_resp,
    input  logic                            srsp_poison,
    input  logic     [          BEAT_W-1:0] srsp_data,
    input  logic                            srsp_last,
    output logic                            head_valid,
    output logic     [          BANK_W-1:0] head_bank,
    output snp_rsp_t                        head_rsp,
    input  logic                            head_pop
);

  typedef struct packed {
    logic [BANK_W-1:0] bank;
    snp_rsp_t          rsp;
  } entry_t;

  logic                                            accept;
  logic   [        BEATS_PER_LINE-2:0][BEAT_W-1:0] beats_q;
  logic   [$clog2(BEATS_PER_LINE)-1:0]             beat_q;
  logic                                            poison_q;  // poison seen on an earlier beat
  logic   [                LINE_W-1:0]             line;
  logic                                            full;
  entry_t                                          push_entry;
  entry_t                                          head_entry;

  assign srsp_ready = enable && !full;
  assign accept = srsp_valid && srsp_ready;

  // BEAT COLLECTION
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q   <= '0;
      poison_q <= 1'b0;
    end else if (accept) begin
      beat_q   <= srsp_last ? '0 : beat_q + 1'b1;
      poison_q <= srsp_last ? 1'b0 : poison_q || srsp_poison;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && !srsp_last) begin
      beats_q[beat_q] <= srsp_data;
    end
  end

  always_comb begin
    for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
      if (beat == int'(beat_q)) begin
        line[beat*BEAT_W+:BEAT_W] = srsp_data;
      end else if (beat < int'(beat_q)) begin
        line[beat*BEAT_W+:BEAT_W] = beats_q[beat];
      end else begin
        line[beat*BEAT_W+:BEAT_W] = '0;
      end
    end
  end

  // QUEUE
  always_comb begin
    push_entry.bank = srsp_id[SNP_SLOT_W+:BANK_W];
    push_entry.rsp.core = CORE_W'(CORE);
    push_entry.rsp.slot = srsp_id[SNP_SLOT_W-1:0];
    push_entry.rsp.resp = snp_rsp_e'(srsp_resp);
    push_entry.rsp.poison = poison_q || srsp_poison;
    push_entry.rsp.data = line;
  end

  bt_flop_fifo #(
      .T    (entry_t),
      .DEPTH(2)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (accept && srsp_last),
      .push_data (push_entry),
      .full      (full),
      .pop       (head_pop),
      .head_valid(head_valid),
      .head      (head_entry)
  );

  assign head_bank = head_entry.bank;
  assign head_rsp  = head_entry.rsp;

endmodule
