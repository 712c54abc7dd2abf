// Reference BCH check bits of an MRAM line, computed bit-serially from the generator polynomial.
package bt_ref_bch_pkg;
  import bt_pkg::LINE_W;
  import bt_pkg::MRAM_CHECK_W;

  // g(x) = m1(x) m3(x) over GF(2^10) with x^10 + x^3 + 1, degree 20
  localparam int BCH_PARITY_W = 20;
  localparam logic [BCH_PARITY_W:0] BCH_GENERATOR = 21'h101877;

  // Data bit j is the coefficient of x^(20+j). The remainder of the data by g(x) gives check
  // bits 0 to 19, and bit 20 is the even parity over the data and those 20 bits.
  function automatic logic [MRAM_CHECK_W-1:0] bch_check(input logic [LINE_W-1:0] data);
    logic [BCH_PARITY_W-1:0] remainder;
    logic feedback;
    remainder = '0;
    for (int position = LINE_W - 1; position >= 0; position--) begin
      feedback  = data[position] ^ remainder[BCH_PARITY_W-1];
      remainder = {remainder[BCH_PARITY_W-2:0], 1'b0};
      if (feedback) remainder ^= BCH_GENERATOR[BCH_PARITY_W-1:0];
    end
    return {^{data, remainder}, remainder};
  endfunction
endpackage
