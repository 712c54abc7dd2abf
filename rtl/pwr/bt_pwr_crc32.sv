// CRC-32 of IEEE 802.3 over a fixed-width vector, bit 0 first.
module bt_pwr_crc32 #(
    parameter int DATA_W = 96
) (
    input  logic [DATA_W-1:0] data_i,
    output logic [      31:0] crc_o
);

  localparam logic [31:0] Polynomial = 32'hEDB8_8320;  // reflected 0x04C11DB7

  typedef logic [31:0][DATA_W-1:0] masks_t;

  // The shift register is linear in the data, so each CRC bit is the parity of a fixed set of
  // data bits, inverted where the all-ones start and the final inversion leave a one.
  function automatic masks_t crc_masks();
    masks_t masks;
    logic [DATA_W-1:0] feedback;
    for (int k = 0; k < 32; k++) masks[k] = '0;
    for (int i = 0; i < DATA_W; i++) begin
      feedback = masks[0];
      feedback[i] = ~feedback[i];
      for (int k = 0; k < 31; k++) begin
        masks[k] = masks[k+1] ^ (Polynomial[k] ? feedback : '0);
      end
      masks[31] = Polynomial[31] ? feedback : '0;
    end
    return masks;
  endfunction

  function automatic logic [31:0] crc_constant();
    logic [31:0] remainder;
    remainder = '1;
    for (int i = 0; i < DATA_W; i++) begin
      remainder = remainder[0] ? (remainder >> 1) ^ Polynomial : remainder >> 1;
    end
    return ~remainder;
  endfunction

  localparam masks_t Masks = crc_masks();
  localparam logic [31:0] Constant = crc_constant();

  always_comb begin
    for (int k = 0; k < 32; k++) begin
      crc_o[k] = Constant[k] ^ (^(data_i & Masks[k]));
    end
  end

endmodule
