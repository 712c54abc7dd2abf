// Core ports, bank hash, credits, prefetchers and the crossbars between the cores and the banks.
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

    // PREFETCH
    input  logic                 prefetch_en,
    output logic [NUM_CORES-1:0] prefetch_issued,
    output logic [NUM_CORES-1:0] prefetch_dropped,

    // BANKS
    bt_bank_port_if.ingress port_if[NUM_BANKS]
);

  localparam int CreditW = $clog2(INPUT_QUEUE_DEPTH + 1);
  localparam int Slots = 2;  // request slots per core

  // BANK STATUS
  logic [NUM_BANKS-1:0] bank_ready;
  logic                 all_ready;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_ready
    assign bank_ready[bank] = port_if[bank].bank_ready;
  end

  assign all_ready = rst_n && (&bank_ready);  // closed from the first cycle of a reset

  // REQUEST PORTS
  logic      [NUM_CORES-1:0][ Slots-1:0]             head_valid;
  logic      [NUM_CORES-1:0][ Slots-1:0][BANK_W-1:0] head_bank;
  bank_req_t [NUM_CORES-1:0][ Slots-1:0]             head_req;
  logic      [NUM_CORES-1:0][ Slots-1:0]             head_pop;
  logic      [NUM_CORES-1:0]                         decode_valid;
  logic      [NUM_CORES-1:0][BANK_W-1:0]             decode_bank;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_req_port
    bt_ingress_req_port #(
        .CORE (core),
        .SLOTS(Slots)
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

  // PREFETCHERS
  logic [NUM_CORES-1:0]                  train_valid;
  logic [NUM_CORES-1:0]                  offer_valid;
  logic [NUM_CORES-1:0][     BANK_W-1:0] offer_bank;
  logic [NUM_CORES-1:0][LINE_ADDR_W-1:0] offer_line;
  logic [NUM_CORES-1:0][       PC_W-1:0] offer_pc;
  logic [NUM_CORES-1:0]                  offer_taken;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_prefetch
    assign train_valid[core] = core_req_valid[core] && core_req_ready[core] &&
        core_req_last[core] && core_req_opcode[core] == REQ_READ_SHARED;

    bt_ingress_prefetch u_prefetch (
        .clk        (clk),
        .rst_n      (rst_n),
        .enable     (prefetch_en),
        .train_valid(train_valid[core]),
        .train_line (core_req_addr[core][ADDR_W-1:OFFSET_W]),
        .train_pc   (core_req_pc[core]),
        .offer_valid(offer_valid[core]),
        .offer_bank (offer_bank[core]),
        .offer_line (offer_line[core]),
        .offer_pc   (offer_pc[core]),
        .offer_taken(offer_taken[core]),
        .issued     (prefetch_issued[core]),
        .dropped    (prefetch_dropped[core])
    );
  end

  // CREDITS
  logic [NUM_CORES-1:0][NUM_BANKS-1:0][CreditW-1:0] credit_q;
  logic [NUM_BANKS-1:0][NUM_CORES-1:0]              credit_return;
  logic [NUM_BANKS-1:0][NUM_CORES-1:0]              send;
  logic [NUM_BANKS-1:0][NUM_CORES-1:0]              prefetch_send;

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
          credit_q[core][bank] <= credit_q[core][bank] -
              CreditW'(send[bank][core] || prefetch_send[bank][core]) +
              CreditW'(credit_return[bank][core]);
        end
      end
    end
  end

  // REQUEST CROSSBAR
  // The two slots of a core that may be sent name different banks, so each bank arbiter sees at
  // most one slot of a core. A prefetch goes to a bank only when no demand request asks for it,
  // and only while the core keeps a credit there for its own next demand request.
  logic      [NUM_BANKS-1:0][NUM_CORES-1:0] bank_request;
  logic      [NUM_BANKS-1:0][NUM_CORES-1:0] bank_slot;  // slot of the core that names the bank
  logic      [NUM_BANKS-1:0][   CORE_W-1:0] bank_grant_core;
  logic      [NUM_BANKS-1:0]                bank_grant_valid;
  logic      [NUM_BANKS-1:0][NUM_CORES-1:0] prefetch_request;
  logic      [NUM_BANKS-1:0][   CORE_W-1:0] prefetch_grant_core;
  logic      [NUM_BANKS-1:0]                prefetch_grant_valid;
  logic      [NUM_BANKS-1:0]                req_valid_q;
  bank_req_t [NUM_BANKS-1:0]                req_q;
  bank_req_t [NUM_CORES-1:0]                prefetch_req;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        bank_slot[bank][core] = head_valid[core][1] && int'(head_bank[core][1]) == bank;
        bank_request[bank][core] = (bank_slot[bank][core] ||
            (head_valid[core][0] && int'(head_bank[core][0]) == bank)) &&
            credit_q[core][bank] != '0 && bank_ready[bank];
        prefetch_request[bank][core] = prefetch_en && offer_valid[core] &&
            int'(offer_bank[core]) == bank && int'(credit_q[core][bank]) >= 2 &&
            bank_ready[bank] && bank_request[bank] == '0;
      end
    end
  end

  always_comb begin
    head_pop = '0;
    offer_taken = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (send[bank][core]) begin
          head_pop[core][bank_slot[bank][core]] = 1'b1;
        end
      end
      offer_taken = offer_taken | prefetch_send[bank];
    end
  end

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      prefetch_req[core] = '0;
      prefetch_req[core].core = CORE_W'(core);
      prefetch_req[core].opcode = REQ_READ_SHARED;
      prefetch_req[core].addr = {offer_line[core], OFFSET_W'(0)};
      prefetch_req[core].pc = offer_pc[core];
      prefetch_req[core].amo_op = AMO_SWAP;
      prefetch_req[core].prefetch = 1'b1;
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

    bt_rr_arbiter #(
        .N(NUM_CORES)
    ) u_prefetch_arbiter (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (prefetch_request[bank]),
        .advance    (1'b1),
        .grant      (prefetch_send[bank]),
        .grant_index(prefetch_grant_core[bank]),
        .grant_valid(prefetch_grant_valid[bank])
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        req_valid_q[bank] <= 1'b0;
      end else begin
        req_valid_q[bank] <= bank_grant_valid[bank] || prefetch_grant_valid[bank];
      end
    end

    always_ff @(posedge clk) begin
      if (bank_grant_valid[bank]) begin
        req_q[bank] <= head_req[bank_grant_core[bank]][bank_slot[bank][bank_grant_core[bank]]];
      end else if (prefetch_grant_valid[bank]) begin
        req_q[bank] <= prefetch_req[prefetch_grant_core[bank]];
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
