// Per-bank order of one core's responses and snoops through bt_ingress_egress.
module bt_ingress_egress_formal
  import bt_pkg::*;
(
    input logic                      clk,
    input logic      [NUM_BANKS-1:0] msg_valid,
    input core_msg_t [NUM_BANKS-1:0] msg,
    input logic                      rsp_ready,
    input logic                      snp_ready
);

  localparam int SEQ_W = REQ_ID_W - BANK_W;

  // RESET
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  // UNIT
  logic [NUM_BANKS-1:0] msg_ready;
  logic rsp_valid;
  logic [$bits(rsp_op_e)-1:0] rsp_opcode;
  logic [REQ_ID_W-1:0] rsp_id;
  logic rsp_last;
  logic snp_valid;
  logic [SNP_ID_W-1:0] snp_id;
  logic [ADDR_W-1:0] snp_addr;

  bt_ingress_egress u_egress (
      .clk       (clk),
      .rst_n     (rst_n),
      .msg_valid (msg_valid),
      .msg       (msg),
      .msg_ready (msg_ready),
      .rsp_valid (rsp_valid),
      .rsp_ready (rsp_ready),
      .rsp_opcode(rsp_opcode),
      .rsp_id    (rsp_id),
      .rsp_grant (),
      .rsp_data  (),
      .rsp_last  (rsp_last),
      .rsp_poison(),
      .rsp_error (),
      .snp_valid (snp_valid),
      .snp_ready (snp_ready),
      .snp_opcode(),
      .snp_id    (snp_id),
      .snp_addr  (snp_addr)
  );

  // NUMBERED MESSAGES
  // Each bank's messages carry their bank and their number in the bank's stream, in the ID of
  // a response and the line of a snoop. The unit never looks at either field.
  logic [NUM_BANKS-1:0][SEQ_W-1:0] accepted_q;
  logic [NUM_BANKS-1:0][SEQ_W-1:0] started_q;
  logic [NUM_BANKS-1:0][SEQ_W-1:0] finished_q;
  logic [NUM_BANKS-1:0] held_q;
  core_msg_t [NUM_BANKS-1:0] held_msg_q;
  logic rsp_busy_q;
  logic snp_busy_q;

  logic rsp_start;
  logic snp_start;
  logic [BANK_W-1:0] rsp_bank;
  logic [SEQ_W-1:0] rsp_seq;
  logic [BANK_W-1:0] snp_bank;
  logic [SEQ_W-1:0] snp_seq;

  assign rsp_start = rsp_valid && !rsp_busy_q;
  assign snp_start = snp_valid && !snp_busy_q;
  assign rsp_bank  = rsp_id[SEQ_W+:BANK_W];
  assign rsp_seq   = rsp_id[SEQ_W-1:0];
  assign snp_bank  = snp_id[SNP_SLOT_W+:BANK_W];
  assign snp_seq   = snp_addr[OFFSET_W+:SEQ_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted_q <= '0;
      started_q <= '0;
      finished_q <= '0;
      held_q <= '0;
      rsp_busy_q <= 1'b0;
      snp_busy_q <= 1'b0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (msg_valid[bank] && msg_ready[bank]) accepted_q[bank] <= accepted_q[bank] + 1'b1;
      end
      held_q <= msg_valid & ~msg_ready;
      rsp_busy_q <= rsp_valid && !(rsp_ready && rsp_last);
      snp_busy_q <= snp_valid && !snp_ready;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        started_q[bank] <= started_q[bank]
            + SEQ_W'(rsp_start && rsp_bank == BANK_W'(bank))
            + SEQ_W'(snp_start && snp_bank == BANK_W'(bank));
        finished_q[bank] <= finished_q[bank]
            + SEQ_W'(rsp_valid && rsp_ready && rsp_last && rsp_bank == BANK_W'(bank))
            + SEQ_W'(snp_valid && snp_ready && snp_bank == BANK_W'(bank));
      end
    end
    held_msg_q <= msg;
  end

  // BANK CONTRACT
  // A bank holds its message until it is taken, as bt_bank_egress does. The line data only
  // travels through the unit, so it is held at zero to keep the proof small.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    a_no_data :
    assume property (@(posedge clk) msg[bank].data == '0);
    a_numbered :
    assume property (@(posedge clk) !msg_valid[bank]
                     || (msg[bank].id == {BANK_W'(bank), accepted_q[bank]}
                         && msg[bank].line_addr == LINE_ADDR_W'({BANK_W'(bank), accepted_q[bank]})));
    a_held :
    assume property (@(posedge clk) !rst_n || !held_q[bank]
                     || (msg_valid[bank] && msg[bank] == held_msg_q[bank]));
  end

  // PROPERTIES
  // Every message starts on its channel in its bank's order, none twice and none skipped, and
  // a snoop starts only when every earlier message of its bank has been fully accepted.
  p_rsp_order :
  assert property (@(posedge clk) !rst_n || !rsp_start || rsp_seq == started_q[rsp_bank]);
  p_snp_order :
  assert property (@(posedge clk) !rst_n || !snp_start || snp_seq == started_q[snp_bank]);
  p_snp_bank :
  assert property (@(posedge clk) !rst_n || !snp_valid
                   || snp_addr[OFFSET_W+SEQ_W+:BANK_W] == snp_bank);
  p_snp_after_rsp :
  assert property (@(posedge clk) !rst_n || !snp_start || finished_q[snp_bank] == started_q[snp_bank]);
  p_one_start :
  assert property (@(posedge clk) !rst_n || !rsp_start || !snp_start || rsp_bank != snp_bank);
  p_started_accepted :
  assert property (@(posedge clk) !rst_n
                   || (SEQ_W'(started_q[0] - finished_q[0]) <= 1 && SEQ_W'(started_q[1] - finished_q[1]) <= 1
                       && SEQ_W'(started_q[2] - finished_q[2]) <= 1 && SEQ_W'(started_q[3] - finished_q[3]) <= 1));


  // INDUCTION INVARIANTS
  // Each staging queue holds the next numbers of its bank, and a channel holds the bank's last
  // started one, which makes the properties provable by induction.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_queue
    logic [1:0] count;
    logic read_ptr;
    logic write_ptr;
    core_msg_t first;
    core_msg_t second;
    logic [SEQ_W-1:0] next_seq;
    logic starting;

    assign count = u_egress.g_stage[bank].u_stage.count_q;
    assign read_ptr = u_egress.g_stage[bank].u_stage.read_ptr_q;
    assign write_ptr = u_egress.g_stage[bank].u_stage.write_ptr_q;
    assign first = u_egress.g_stage[bank].u_stage.entries_q[read_ptr];
    assign second = u_egress.g_stage[bank].u_stage.entries_q[!read_ptr];
    assign starting = (rsp_start && rsp_bank == BANK_W'(bank))
        || (snp_start && snp_bank == BANK_W'(bank));
    assign next_seq = started_q[bank] + SEQ_W'(starting);

    p_queue_count :
    assert property (@(posedge clk) !rst_n || (count <= 2 && write_ptr == (read_ptr ^ count[0])
                     && accepted_q[bank] - next_seq == SEQ_W'(count)));
    p_queue_first :
    assert property (@(posedge clk) !rst_n || count == 0
                     || (first.id == {BANK_W'(bank), next_seq} && first.data == '0
                         && first.line_addr == LINE_ADDR_W'({BANK_W'(bank), next_seq})));
    p_queue_second :
    assert property (@(posedge clk) !rst_n || count < 2
                     || (second.id == {BANK_W'(bank), next_seq + 1'b1} && second.data == '0
                         && second.line_addr == LINE_ADDR_W'({BANK_W'(bank), next_seq + 1'b1})));
    p_held_numbered :
    assert property (@(posedge clk) !rst_n || !held_q[bank]
                     || (held_msg_q[bank].id == {BANK_W'(bank), accepted_q[bank]}
                         && held_msg_q[bank].line_addr
                            == LINE_ADDR_W'({BANK_W'(bank), accepted_q[bank]})));
    p_channel_count :
    assert property (@(posedge clk) !rst_n
                     || started_q[bank] - finished_q[bank]
                        == SEQ_W'((rsp_busy_q && rsp_bank == BANK_W'(bank))
                                  || (snp_busy_q && snp_bank == BANK_W'(bank))));
  end

  p_rsp_busy :
  assert property (@(posedge clk) !rst_n || ((!rsp_busy_q || rsp_valid)
                   && (rsp_busy_q || u_egress.rsp_beat_q == '0)
                   && (!rsp_valid || rsp_seq == started_q[rsp_bank] - SEQ_W'(rsp_busy_q))
                   && (!rsp_valid || u_egress.rsp_bank_q == rsp_bank)));
  p_snp_busy :
  assert property (@(posedge clk) !rst_n || ((!snp_busy_q || snp_valid)
                   && (!snp_valid || snp_seq == started_q[snp_bank] - SEQ_W'(snp_busy_q))
                   && (!snp_valid || snp_addr[ADDR_W-1:OFFSET_W]
                       == LINE_ADDR_W'({snp_bank, snp_seq}))));
  p_one_bank :
  assert property (@(posedge clk) !rst_n || !rsp_valid || !snp_valid || rsp_bank != snp_bank);
  p_channel_beat :
  assert property (@(posedge clk) !rst_n || !rsp_valid || rsp_opcode == RSP_DATA
                   || u_egress.rsp_beat_q == '0);
endmodule
