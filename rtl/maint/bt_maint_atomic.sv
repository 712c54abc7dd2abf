// Atomic ALU: read-modify-write of one 32- or 64-bit field of a line.
module bt_maint_atomic
  import bt_pkg::*;
(
    input  logic    [  LINE_W-1:0] line,
    input  logic    [OFFSET_W-1:2] offset,    // alignment is checked before the ALU
    input  amo_op_e                op,
    input  logic                   size64,
    input  logic    [2*WORD_W-1:0] operand,
    output logic    [  LINE_W-1:0] new_line,
    output logic    [  WORD_W-1:0] old_value
);

  localparam int HALF_W = WORD_W / 2;
  localparam int WORD_INDEX_W = $clog2(WORDS_PER_LINE);

  // OPERANDS
  // A 32-bit operation works on the low half of every value and leaves the upper half zero.
  logic [WORD_INDEX_W-1:0] word_index;
  logic [WORD_W-1:0] word;
  logic [WORD_W-1:0] old;
  logic [WORD_W-1:0] value;
  logic [WORD_W-1:0] swap;
  logic [WORD_W-1:0] sum;
  logic signed_less;
  logic unsigned_less;
  logic [WORD_W-1:0] result;

  assign word_index = offset[OFFSET_W-1:3];
  assign word = line[word_index*WORD_W+:WORD_W];

  always_comb begin
    if (size64) begin
      old   = word;
      value = operand[WORD_W-1:0];
      swap  = operand[WORD_W+:WORD_W];
    end else begin
      old   = {{HALF_W{1'b0}}, offset[2] ? word[HALF_W+:HALF_W] : word[HALF_W-1:0]};
      value = {{HALF_W{1'b0}}, operand[HALF_W-1:0]};
      swap  = {{HALF_W{1'b0}}, operand[WORD_W+:HALF_W]};
    end
  end

  // OPERATION
  always_comb begin
    sum = old + value;
    unsigned_less = old < value;
    if (size64) signed_less = $signed(old) < $signed(value);
    else signed_less = $signed(old[HALF_W-1:0]) < $signed(value[HALF_W-1:0]);

    case (op)
      AMO_SWAP: result = value;
      AMO_ADD:  result = sum;
      AMO_AND:  result = old & value;
      AMO_OR:   result = old | value;
      AMO_XOR:  result = old ^ value;
      AMO_SMIN: result = signed_less ? old : value;
      AMO_SMAX: result = signed_less ? value : old;
      AMO_UMIN: result = unsigned_less ? old : value;
      AMO_UMAX: result = unsigned_less ? value : old;
      AMO_CAS:  result = (old == value) ? swap : old;
      default:  result = old;
    endcase
  end

  // WRITE BACK INTO THE LINE
  always_comb begin
    new_line = line;
    if (size64) begin
      new_line[word_index*WORD_W+:WORD_W] = result;
    end else if (offset[2]) begin
      new_line[word_index*WORD_W+HALF_W+:HALF_W] = result[HALF_W-1:0];
    end else begin
      new_line[word_index*WORD_W+:HALF_W] = result[HALF_W-1:0];
    end
  end

  assign old_value = old;

endmodule
