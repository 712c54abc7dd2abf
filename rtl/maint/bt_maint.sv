// Maintenance sequencer: set/way, by-address and flush-all operations offered to the banks.
module bt_maint
  import bt_pkg::*;
#(
    parameter int SETS_PER_BANK = DEFAULT_SETS_PER_BANK
) (
    input  logic             clk,
    input  logic             rst_n,
    input  maint_cmd_t       cmd,
           bt_maint_if.maint maint_if[NUM_BANKS],
    output logic             busy,
    output logic             done
);

  localparam int SetW = $clog2(SETS_PER_BANK);
  localparam int PositionW = SetW + WAY_W;  // {set, way} of the flush walk
  localparam int PendingW = 8;

  // COMMAND DECODE
  logic                        accept;
  logic                        by_address;
  logic                        by_set_way;
  logic      [     BANK_W-1:0] address_bank;
  logic                        busy_q;
  logic                        done_q;
  logic                        flush_q;
  maint_op_e                   op_q;
  logic      [LINE_ADDR_W-1:0] line_q;

  assign accept = cmd.start && !busy_q;
  assign by_address = cmd.op == MAINT_CLEAN_ADDR || cmd.op == MAINT_CLEAN_INV_ADDR;
  assign by_set_way = cmd.op == MAINT_CLEAN_SET_WAY || cmd.op == MAINT_CLEAN_INV_SET_WAY
      || cmd.op == MAINT_INVALIDATE_SET_WAY;
  assign address_bank = bank_of(cmd.addr);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
      op_q    <= MAINT_CLEAN_SET_WAY;
      line_q  <= '0;
    end else if (accept) begin
      flush_q <= cmd.flush_all;
      op_q    <= cmd.flush_all ? MAINT_CLEAN_INV_SET_WAY : cmd.op;
      line_q  <= cmd.addr[ADDR_W-1:OFFSET_W];
    end
  end

  // PER-BANK ISSUE
  // Every bank walks its own positions and counts its own accepted operations, so a flush runs
  // in the four banks at once and never waits for one operation's op_done before the next.
  logic [NUM_BANKS-1:0]                active_q;
  logic [NUM_BANKS-1:0][PositionW-1:0] position_q;
  logic [NUM_BANKS-1:0][ PendingW-1:0] pending_q;
  logic [NUM_BANKS-1:0]                fire;
  logic [NUM_BANKS-1:0]                last;
  logic [NUM_BANKS-1:0]                op_done;
  logic [NUM_BANKS-1:0]                active_next;
  logic [NUM_BANKS-1:0][ PendingW-1:0] pending_next;
  logic [NUM_BANKS-1:0]                start_bank;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign op_done[bank] = maint_if[bank].op_done;
    assign fire[bank] = active_q[bank] && maint_if[bank].op_ready;
    assign last[bank] = !flush_q || position_q[bank] == '1;

    assign maint_if[bank].op_valid = active_q[bank];
    assign maint_if[bank].op = op_q;
    assign maint_if[bank].set = position_q[bank][WAY_W+:SetW];
    assign maint_if[bank].way = position_q[bank][WAY_W-1:0];
    assign maint_if[bank].line = line_q;

    always_comb begin
      if (cmd.flush_all) start_bank[bank] = 1'b1;
      else if (by_address) start_bank[bank] = address_bank == BANK_W'(bank);
      else if (by_set_way) start_bank[bank] = cmd.bank == BANK_W'(bank);
      else start_bank[bank] = 1'b0;

      if (accept) active_next[bank] = start_bank[bank];
      else if (fire[bank] && last[bank]) active_next[bank] = 1'b0;
      else active_next[bank] = active_q[bank];

      pending_next[bank] = pending_q[bank] + PendingW'(fire[bank]) - PendingW'(op_done[bank]);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        active_q[bank]   <= 1'b0;
        position_q[bank] <= '0;
        pending_q[bank]  <= '0;
      end else begin
        active_q[bank]  <= active_next[bank];
        pending_q[bank] <= pending_next[bank];
        if (accept) begin
          position_q[bank] <= cmd.flush_all ? '0 : {cmd.set[SetW-1:0], cmd.way};
        end else if (fire[bank] && !last[bank]) begin
          position_q[bank] <= position_q[bank] + PositionW'(1);
        end
      end
    end
  end

  // COMPLETION
  // busy falls and done pulses in the cycle after the last op_done, or after the start of an
  // operation that reaches no bank.
  logic finish;

  assign finish = busy_q && active_next == '0 && pending_next == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= finish;
      if (accept) busy_q <= 1'b1;
      else if (finish) busy_q <= 1'b0;
    end
  end

  assign busy = busy_q;
  assign done = done_q;

endmodule
