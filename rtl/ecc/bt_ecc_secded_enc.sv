// Hsiao SECDED check-bit generator.
module bt_ecc_secded_enc #(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = bt_pkg::secded_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] data_i,
    output logic [CHECK_W-1:0] check_o
);
  import bt_ecc_pkg::*;

  localparam secded_columns_t COLUMNS = secded_columns(DATA_W, CHECK_W);

  if (CHECK_W > SECDED_MAX_CHECK_W) begin : gen_width_check
    $error("bt_ecc_secded_enc: DATA_W %0d is wider than the column table", DATA_W);
  end

  always_comb begin
    check_o = '0;
    for (int i = 0; i < DATA_W; i++) begin
      check_o ^= {CHECK_W{data_i[i]}} & COLUMNS[i][CHECK_W-1:0];
    end
  end

endmodule
