// One core request port: beat collection, bank decode and two age-ordered slots.
module bt_ingress_req_port
  import bt_pkg::*;
#(
    parameter int CORE  = 0,
    parameter int SLOTS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic enable,  // out of reset and every bank ready
    input logic req_valid,
    output logic req_ready,
    input logic [$bits(req_op_e)-1:0] req_opcode,
    input logic [REQ_ID_W-1:0] req_id,
    input logic [ADDR_W-1:0] req_addr,
    input logic [PC_W-1:0] req_pc,
    input logic [$bits(amo_op_e)-1:0] req_amo_op,
    input logic req_amo_size64,
    input logic req_poison,
    input logic [BEAT_W-1:0] req_data,
    input logic req_last,
    output logic [SLOTS-1:0] head_valid,  // slot may be sent now
    output logic [SLOTS-1:0][BANK_W-1:0] head_bank,
    output bank_req_t [SLOTS-1:0] head_req,
    input logic [SLOTS-1:0] head_pop,
    output logic decode_valid,  // a beat was accepted this cycle
    output logic [BANK_W-1:0] decode_bank
);

  typedef struct packed {
    logic [BANK_W-1:0] bank;
    bank_req_t         req;
  } entry_t;

  logic                                            accept;
  logic   [        BEATS_PER_LINE-2:0][BEAT_W-1:0] beats_q;  // WriteBack beats before the last
  logic   [$clog2(BEATS_PER_LINE)-1:0]             beat_q;
  logic   [                LINE_W-1:0]             line;
  logic                                            full;
  entry_t                                          push_entry;

  if (SLOTS != 2) begin : g_slots_error
    $error("bt_ingress_req_port: the age logic is written for two slots");
  end

  assign req_ready = enable && !full;
  assign accept = req_valid && req_ready;
  assign decode_valid = accept;
  assign decode_bank = bank_of(req_addr);

  // BEAT COLLECTION
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (accept) begin
      beat_q <= req_last ? '0 : beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && !req_last) begin
      beats_q[beat_q] <= req_data;
    end
  end

  // The beat that carries last lands at its own position, so a one-beat request keeps its
  // operands in bits [127:0] and a WriteBack gets the whole line.
  always_comb begin
    for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
      if (beat == int'(beat_q)) begin
        line[beat*BEAT_W+:BEAT_W] = req_data;
      end else if (beat < int'(beat_q)) begin
        line[beat*BEAT_W+:BEAT_W] = beats_q[beat];
      end else begin
        line[beat*BEAT_W+:BEAT_W] = '0;
      end
    end
  end

  // QUEUE
  always_comb begin
    push_entry.bank = decode_bank;
    push_entry.req.core = CORE_W'(CORE);
    push_entry.req.opcode = req_op_e'(req_opcode);
    push_entry.req.id = req_id;
    push_entry.req.addr = req_addr;
    push_entry.req.pc = req_pc;
    push_entry.req.amo_op = amo_op_e'(req_amo_op);
    push_entry.req.amo_size64 = req_amo_size64;
    push_entry.req.prefetch = 1'b0;
    push_entry.req.poison = req_poison;
    push_entry.req.data = line;
  end

  // SLOTS
  // The younger slot may leave first when it names another bank, so a request that waits for
  // one bank's credit does not hold the core's requests to other banks. Requests to one bank
  // leave in arrival order, which keeps every line's order.
  entry_t [SLOTS-1:0] slot_q;
  logic   [SLOTS-1:0] slot_valid_q;
  logic               older_q;  // older slot while both are valid
  logic               push;
  logic               push_slot;

  assign push      = accept && req_last;
  assign full      = &slot_valid_q;
  assign push_slot = slot_valid_q[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      older_q <= 1'b0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (push && int'(push_slot) == slot) begin
          slot_valid_q[slot] <= 1'b1;
        end else if (head_pop[slot]) begin
          slot_valid_q[slot] <= 1'b0;
        end
      end
      if (push) begin
        older_q <= (slot_valid_q[!push_slot] && !head_pop[!push_slot]) ? !push_slot : push_slot;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      slot_q[push_slot] <= push_entry;
    end
  end

  // A younger slot waits behind an older one for the same bank.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_head
    localparam logic Other = !slot;

    assign head_valid[slot] = slot_valid_q[slot] &&
        !(slot_valid_q[Other] && older_q == Other && slot_q[Other].bank == slot_q[slot].bank);
    assign head_bank[slot] = slot_q[slot].bank;
    assign head_req[slot] = slot_q[slot].req;
  end

endmodule
