// Core ports, bank hash, credits and the crossbars between the cores and the banks.
module bt_ingress
  import bt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // REQUESTS
    input  logic [NUM_CORES-1:0]                      core_req_valid,
    output logic [NUM_CORES-1:0]                      core_req_ready,
    input  logic [NUM_CORES-1:0][$bits(req_op_e)-1:0] core_req_opcode,
    input  logic [NUM_CORES-1:0][       REQ_ID_W-1:0] core_req_id,
    input  logic [NUM_CORES-1:0][         ADDR_W-1:0] core_req_addr,
    input  logic [NUM_CORES-1:0][           PC_W-1:0] core_req_pc,
    input  logic [NUM_CORES-1:0][$bits(amo_op_e)-1:0] core_req_amo_op,
    input  logic [NUM_CORES-1:0]                      core_req_amo_size64,
    input  logic [NUM_CORES-1:0]                      core_req_poison,
    input  logic [NUM_CORES-1:0][         BEAT_W-1:0] core_req_data,
    input  logic [NUM_CORES-1:0]                      core_req_last,

    // RESPONSES
    output logic [NUM_CORES-1:0]                      core_rsp_valid,
    input  logic [NUM_CORES-1:0]                      core_rsp_ready,
    output logic [NUM_CORES-1:0][$bits(rsp_op_e)-1:0] core_rsp_opcode,
    output logic [NUM_CORES-1:0][       REQ_ID_W-1:0] core_rsp_id,
    output logic [NUM_CORES-1:0][ $bits(grant_e)-1:0] core_rsp_grant,
    output logic [NUM_CORES-1:0][         BEAT_W-1:0] core_rsp_data,
    output logic [NUM_CORES-1:0]                      core_rsp_last,
    output logic [NUM_CORES-1:0]                      core_rsp_poison,
    output logic [NUM_CORES-1:0]                      core_rsp_error,

    // SNOOPS
    output logic [NUM_CORES-1:0]                      core_snp_valid,
    input  logic [NUM_CORES-1:0]                      core_snp_ready,
    output logic [NUM_CORES-1:0][$bits(snp_op_e)-1:0] core_snp_opcode,
    output logic [NUM_CORES-1:0][       SNP_ID_W-1:0] core_snp_id,
    output logic [NUM_CORES-1:0][         ADDR_W-1:0] core_snp_addr,

    // SNOOP RESPONSES
    input  logic [NUM_CORES-1:0]                       core_snprsp_valid,
    output logic [NUM_CORES-1:0]                       core_snprsp_ready,
    input  logic [NUM_CORES-1:0][        SNP_ID_W-1:0] core_snprsp_id,
    input  logic [NUM_CORES-1:0][$bits(snp_rsp_e)-1:0] core_snprsp_resp,
    input  logic [NUM_CORES-1:0]                       core_snprsp_poison,
    input  logic [NUM_CORES-1:0][          BEAT_W-1:0] core_snprsp_data,
    input  logic [NUM_CORES-1:0]                       core_snprsp_last,

    // BANKS
    bt_bank_port_if.ingress port_if[NUM_BANKS]
);

  localparam int CreditW = $clog2(INPUT_QUEUE_DEPTH + 1);

  // BANK STATUS
  logic [NUM_BANKS-1:0] bank_ready;
  logic                 all_ready;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_ready
    assign bank_ready[bank] = port_if[bank].bank_ready;
  end

  assign all_ready = &bank_ready;

  // REQUEST PORTS
  logic      [NUM_CORES-1:0]             head_valid;
  logic      [NUM_CORES-1:0][BANK_W-1:0] head_bank;
  bank_req_t [NUM_CORES-1:0]             head_req;
  logic      [NUM_CORES-1:0]             head_pop;
  logic      [NUM_CORES-1:0]             decode_valid;
  logic      [NUM_CORES-1:0][BANK_W-1:0] decode_bank;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_req_port
    bt_ingress_req_port #(
        .CORE(core)
    ) u_req_port (
        .clk           (clk),
        .rst_n         (rst_n),
        .enable        (all_ready),
        .req_valid     (core_req_valid[core]),
        .req_ready     (core_req_ready[core]),
        .req_opcode    (core_req_opcode[core]),
        .req_id        (core_req_id[core]),
        .req_addr      (core_req_addr[core]),
        .req_pc        (core_req_pc[core]),
        .req_amo_op    (core_req_amo_op[core]),
        .req_amo_size64(core_req_amo_size64[core]),
        .req_poison    (core_req_poison[core]),
        .req_data      (core_req_data[core]),
        .req_last      (core_req_last[core]),
        .head_valid    (head_valid[core]),
        .head_bank     (head_bank[core]),
        .head_req      (head_req[core]),
        .head_pop      (head_pop[core]),
        .decode_valid  (decode_valid[core]),
        .decode_bank   (decode_bank[core])
    );
  end

  // CREDITS
  logic [NUM_CORES-1:0][NUM_BANKS-1:0][CreditW-1:0] credit_q;
  logic [NUM_BANKS-1:0][NUM_CORES-1:0]              credit_return;
  logic [NUM_BANKS-1:0][NUM_CORES-1:0]              send;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_credit_return
    assign credit_return[bank] = port_if[bank].req_credit;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          credit_q[core][bank] <= CreditW'(INPUT_QUEUE_DEPTH);
        end
      end
    end else begin
      for (int core = 0; core < NUM_CORES; core++) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          credit_q[core][bank] <= credit_q[core][bank] - CreditW'(send[bank][core]) +
                                  CreditW'(credit_return[bank][core]);
        end
      end
    end
  end

  // REQUEST CROSSBAR
  // Each core offers only its queue head, which names one bank, so the per-bank arbiters
  // never grant one core twice.
  logic      [NUM_BANKS-1:0][NUM_CORES-1:0] bank_request;
  logic      [NUM_BANKS-1:0][   CORE_W-1:0] bank_grant_core;
  logic      [NUM_BANKS-1:0]                bank_grant_valid;
  logic      [NUM_BANKS-1:0]                req_valid_q;
  bank_req_t [NUM_BANKS-1:0]                req_q;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        bank_request[bank][core] = head_valid[core] && int'(head_bank[core]) == bank &&
                                   credit_q[core][bank] != '0 && bank_ready[bank];
      end
    end
  end

  always_comb begin
    head_pop = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      head_pop = head_pop | send[bank];
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_req_xbar
    bt_rr_arbiter #(
        .N(NUM_CORES)
    ) u_arbiter (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (bank_request[bank]),
        .advance    (1'b1),
        .grant      (send[bank]),
        .grant_index(bank_grant_core[bank]),
        .grant_valid(bank_grant_valid[bank])
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        req_valid_q[bank] <= 1'b0;
      end else begin
        req_valid_q[bank] <= bank_grant_valid[bank];
      end
    end

    always_ff @(posedge clk) begin
      if (bank_grant_valid[bank]) begin
        req_q[bank] <= head_req[bank_grant_core[bank]];
      end
    end

    assign port_if[bank].req_valid = req_valid_q[bank];
    assign port_if[bank].req = req_q[bank];
  end

  // EARLY WAKE
  logic [NUM_BANKS-1:0] wake_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wake_q <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        logic hit;
        hit = 1'b0;
        for (int core = 0; core < NUM_CORES; core++) begin
          hit = hit || (decode_valid[core] && int'(decode_bank[core]) == bank);
        end
        wake_q[bank] <= hit;
      end
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_wake
    assign port_if[bank].wake = wake_q[bank];
  end

  // SNOOP RESPONSE PORTS
  logic     [NUM_CORES-1:0]             srsp_head_valid;
  logic     [NUM_CORES-1:0][BANK_W-1:0] srsp_head_bank;
  snp_rsp_t [NUM_CORES-1:0]             srsp_head;
  logic     [NUM_CORES-1:0]             srsp_head_pop;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_srsp_port
    bt_ingress_srsp_port #(
        .CORE(core)
    ) u_srsp_port (
        .clk        (clk),
        .rst_n      (rst_n),
        .enable     (all_ready),
        .srsp_valid (core_snprsp_valid[core]),
        .srsp_ready (core_snprsp_ready[core]),
        .srsp_id    (core_snprsp_id[core]),
        .srsp_resp  (core_snprsp_resp[core]),
        .srsp_poison(core_snprsp_poison[core]),
        .srsp_data  (core_snprsp_data[core]),
        .srsp_last  (core_snprsp_last[core]),
        .head_valid (srsp_head_valid[core]),
        .head_bank  (srsp_head_bank[core]),
        .head_rsp   (srsp_head[core]),
        .head_pop   (srsp_head_pop[core])
    );
  end

  // SNOOP RESPONSE CROSSBAR
  logic     [NUM_BANKS-1:0][NUM_CORES-1:0] srsp_request;
  logic     [NUM_BANKS-1:0][NUM_CORES-1:0] srsp_grant;
  logic     [NUM_BANKS-1:0][   CORE_W-1:0] srsp_grant_core;
  logic     [NUM_BANKS-1:0]                srsp_grant_valid;
  logic     [NUM_BANKS-1:0]                srsp_free;
  logic     [NUM_BANKS-1:0]                srsp_valid_q;
  snp_rsp_t [NUM_BANKS-1:0]                srsp_q;

  always_comb begin
    srsp_head_pop = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        srsp_request[bank][core] = srsp_head_valid[core] && int'(srsp_head_bank[core]) == bank;
      end
      if (srsp_free[bank]) begin
        srsp_head_pop = srsp_head_pop | srsp_grant[bank];
      end
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_srsp_xbar
    assign srsp_free[bank] = !srsp_valid_q[bank] || port_if[bank].srsp_ready;

    bt_rr_arbiter #(
        .N(NUM_CORES)
    ) u_arbiter (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (srsp_request[bank]),
        .advance    (srsp_free[bank]),
        .grant      (srsp_grant[bank]),
        .grant_index(srsp_grant_core[bank]),
        .grant_valid(srsp_grant_valid[bank])
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        srsp_valid_q[bank] <= 1'b0;
      end else if (srsp_free[bank]) begin
        srsp_valid_q[bank] <= srsp_grant_valid[bank];
      end
    end

    always_ff @(posedge clk) begin
      if (srsp_free[bank] && srsp_grant_valid[bank]) begin
        srsp_q[bank] <= srsp_head[srsp_grant_core[bank]];
      end
    end

    assign port_if[bank].srsp_valid = srsp_valid_q[bank];
    assign port_if[bank].srsp = srsp_q[bank];
  end

  // RESPONSE AND SNOOP CROSSBAR
  logic      [NUM_CORES-1:0][NUM_BANKS-1:0] msg_valid;
  core_msg_t [NUM_CORES-1:0][NUM_BANKS-1:0] msg;
  logic      [NUM_CORES-1:0][NUM_BANKS-1:0] msg_ready;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_msg_bank
    for (genvar core = 0; core < NUM_CORES; core++) begin : g_msg_core
      assign msg_valid[core][bank] = port_if[bank].msg_valid[core];
      assign msg[core][bank] = port_if[bank].msg[core];
      assign port_if[bank].msg_ready[core] = msg_ready[core][bank];
    end
  end

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_egress
    bt_ingress_egress u_egress (
        .clk       (clk),
        .rst_n     (rst_n),
        .msg_valid (msg_valid[core]),
        .msg       (msg[core]),
        .msg_ready (msg_ready[core]),
        .rsp_valid (core_rsp_valid[core]),
        .rsp_ready (core_rsp_ready[core]),
        .rsp_opcode(core_rsp_opcode[core]),
        .rsp_id    (core_rsp_id[core]),
        .rsp_grant (core_rsp_grant[core]),
        .rsp_data  (core_rsp_data[core]),
        .rsp_last  (core_rsp_last[core]),
        .rsp_poison(core_rsp_poison[core]),
        .rsp_error (core_rsp_error[core]),
        .snp_valid (core_snp_valid[core]),
        .snp_ready (core_snp_ready[core]),
        .snp_opcode(core_snp_opcode[core]),
        .snp_id    (core_snp_id[core]),
        .snp_addr  (core_snp_addr[core])
    );
  end

endmodule
