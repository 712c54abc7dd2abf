// Hsiao SECDED checker and corrector.
module bt_ecc_secded_dec #(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = bt_pkg::secded_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] data_i,
    input  logic [CHECK_W-1:0] check_i,
    output logic [ DATA_W-1:0] data_o,
    output logic [CHECK_W-1:0] check_o,
    output logic               single_o,
    output logic               double_o,
    output logic [CHECK_W-1:0] syndrome_o
);
  import bt_ecc_pkg::*;

  localparam secded_columns_t COLUMNS = secded_columns(DATA_W, CHECK_W);

  logic [CHECK_W-1:0] expected_check;
  logic [ DATA_W-1:0] data_flip;
  logic [CHECK_W-1:0] check_flip;

  // SYNDROME
  bt_ecc_secded_enc #(
      .DATA_W(DATA_W)
  ) u_encode (
      .data_i (data_i),
      .check_o(expected_check)
  );

  assign syndrome_o = expected_check ^ check_i;

  // CORRECTION
  always_comb begin
    for (int i = 0; i < DATA_W; i++) begin
      data_flip[i] = syndrome_o == COLUMNS[i][CHECK_W-1:0];
    end
    for (int j = 0; j < CHECK_W; j++) begin
      check_flip[j] = syndrome_o == (CHECK_W'(1'b1) << j);
    end
  end

  assign data_o   = data_i ^ data_flip;
  assign check_o  = check_i ^ check_flip;

  // A syndrome that matches no column is reported as uncorrectable, which also covers
  // odd-weight syndromes of the columns left unused at narrow widths.
  assign single_o = |{data_flip, check_flip};
  assign double_o = |syndrome_o & ~single_o;

endmodule
