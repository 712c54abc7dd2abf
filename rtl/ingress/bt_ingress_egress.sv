// Response and snoop channels of one core, fed by the ordered message streams of the four banks.
module bt_ingress_egress
  import bt_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic      [      NUM_BANKS-1:0] msg_valid,
    input  core_msg_t [      NUM_BANKS-1:0] msg,
    output logic      [      NUM_BANKS-1:0] msg_ready,
    output logic                            rsp_valid,
    input  logic                            rsp_ready,
    output logic      [$bits(rsp_op_e)-1:0] rsp_opcode,
    output logic      [       REQ_ID_W-1:0] rsp_id,
    output logic      [ $bits(grant_e)-1:0] rsp_grant,
    output logic      [         BEAT_W-1:0] rsp_data,
    output logic                            rsp_last,
    output logic                            rsp_poison,
    output logic                            rsp_error,
    output logic                            snp_valid,
    input  logic                            snp_ready,
    output logic      [$bits(snp_op_e)-1:0] snp_opcode,
    output logic      [       SNP_ID_W-1:0] snp_id,
    output logic      [         ADDR_W-1:0] snp_addr
);

  localparam int BeatW = $clog2(BEATS_PER_LINE);

  // STAGING QUEUES
  logic      [NUM_BANKS-1:0] stage_full;
  logic      [NUM_BANKS-1:0] stage_valid;
  core_msg_t [NUM_BANKS-1:0] stage_head;
  logic      [NUM_BANKS-1:0] stage_pop;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_stage
    assign msg_ready[bank] = !stage_full[bank];

    bt_flop_fifo #(
        .T    (core_msg_t),
        .DEPTH(2)
    ) u_stage (
        .clk       (clk),
        .rst_n     (rst_n),
        .push      (msg_valid[bank] && msg_ready[bank]),
        .push_data (msg[bank]),
        .full      (stage_full[bank]),
        .pop       (stage_pop[bank]),
        .head_valid(stage_valid[bank]),
        .head      (stage_head[bank])
    );
  end

  // CHANNEL REGISTERS
  logic                      rsp_valid_q;
  logic    [     BANK_W-1:0] rsp_bank_q;
  rsp_op_e                   rsp_op_q;
  logic    [   REQ_ID_W-1:0] rsp_id_q;
  grant_e                    rsp_grant_q;
  logic                      rsp_poison_q;
  logic                      rsp_error_q;
  logic    [     LINE_W-1:0] rsp_line_q;
  logic    [      BeatW-1:0] rsp_beat_q;
  logic                      rsp_done;
  logic                      rsp_free;

  logic                      snp_valid_q;
  logic    [     BANK_W-1:0] snp_bank_q;
  snp_op_e                   snp_op_q;
  logic    [ SNP_SLOT_W-1:0] snp_slot_q;
  logic    [LINE_ADDR_W-1:0] snp_line_q;
  logic                      snp_done;
  logic                      snp_free;

  assign rsp_last = (rsp_op_q != RSP_DATA) || (int'(rsp_beat_q) == BEATS_PER_LINE - 1);
  assign rsp_done = rsp_valid_q && rsp_ready && rsp_last;
  assign rsp_free = !rsp_valid_q || rsp_done;
  assign snp_done = snp_valid_q && snp_ready;
  assign snp_free = !snp_valid_q || snp_done;

  // ORDER RULE
  // A bank is busy while one of its messages is on either channel. Its next message may load
  // in the cycle the last beat is taken, which puts it on a channel one cycle later.
  logic [NUM_BANKS-1:0] bank_busy;
  logic [NUM_BANKS-1:0] rsp_request;
  logic [NUM_BANKS-1:0] snp_request;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_busy[bank] = (rsp_valid_q && !rsp_done && int'(rsp_bank_q) == bank) ||
                        (snp_valid_q && !snp_done && int'(snp_bank_q) == bank);
      rsp_request[bank] = stage_valid[bank] && !stage_head[bank].is_snoop && !bank_busy[bank];
      snp_request[bank] = stage_valid[bank] && stage_head[bank].is_snoop && !bank_busy[bank];
    end
  end

  // ARBITRATION
  logic [NUM_BANKS-1:0] rsp_grant_vec;
  logic [   BANK_W-1:0] rsp_grant_bank;
  logic                 rsp_load;
  logic [NUM_BANKS-1:0] snp_grant_vec;
  logic [   BANK_W-1:0] snp_grant_bank;
  logic                 snp_load;

  bt_rr_arbiter #(
      .N(NUM_BANKS)
  ) u_rsp_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (rsp_request),
      .advance    (rsp_free),
      .grant      (rsp_grant_vec),
      .grant_index(rsp_grant_bank),
      .grant_valid(rsp_load)
  );

  bt_rr_arbiter #(
      .N(NUM_BANKS)
  ) u_snp_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (snp_request),
      .advance    (snp_free),
      .grant      (snp_grant_vec),
      .grant_index(snp_grant_bank),
      .grant_valid(snp_load)
  );

  assign stage_pop = (rsp_free ? rsp_grant_vec : '0) | (snp_free ? snp_grant_vec : '0);

  // RESPONSE CHANNEL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_beat_q  <= '0;
    end else if (rsp_free) begin
      rsp_valid_q <= rsp_load;
      rsp_beat_q  <= '0;
    end else if (rsp_ready) begin
      rsp_beat_q <= rsp_beat_q + 1'b1;
    end
  end

  // Data beats leave from the bottom of the line register, which shifts down after each beat.
  always_ff @(posedge clk) begin
    if (rsp_free && rsp_load) begin
      rsp_bank_q   <= rsp_grant_bank;
      rsp_op_q     <= stage_head[rsp_grant_bank].rsp_op;
      rsp_id_q     <= stage_head[rsp_grant_bank].id;
      rsp_grant_q  <= stage_head[rsp_grant_bank].grant;
      rsp_poison_q <= stage_head[rsp_grant_bank].poison;
      rsp_error_q  <= stage_head[rsp_grant_bank].error;
      rsp_line_q   <= stage_head[rsp_grant_bank].data;
    end else if (rsp_valid_q && rsp_ready) begin
      rsp_line_q <= rsp_line_q >> BEAT_W;
    end
  end

  assign rsp_valid  = rsp_valid_q;
  assign rsp_opcode = rsp_op_q;
  assign rsp_id     = rsp_id_q;
  assign rsp_grant  = rsp_grant_q;
  assign rsp_data   = rsp_line_q[BEAT_W-1:0];
  assign rsp_poison = rsp_poison_q;
  assign rsp_error  = rsp_error_q;

  // SNOOP CHANNEL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snp_valid_q <= 1'b0;
    end else if (snp_free) begin
      snp_valid_q <= snp_load;
    end
  end

  always_ff @(posedge clk) begin
    if (snp_free && snp_load) begin
      snp_bank_q <= snp_grant_bank;
      snp_op_q   <= stage_head[snp_grant_bank].snp_op;
      snp_slot_q <= stage_head[snp_grant_bank].snp_slot;
      snp_line_q <= stage_head[snp_grant_bank].line_addr;
    end
  end

  assign snp_valid  = snp_valid_q;
  assign snp_opcode = snp_op_q;
  assign snp_id     = {snp_bank_q, snp_slot_q};
  assign snp_addr   = {snp_line_q, OFFSET_W'(0)};

endmodule
