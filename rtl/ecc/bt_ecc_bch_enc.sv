// MRAM line BCH check-bit generator.
module bt_ecc_bch_enc
  import bt_pkg::*;
  import bt_ecc_bch_tables_pkg::*;
(
    input  logic [      LINE_W-1:0] data_i,
    output logic [MRAM_CHECK_W-1:0] check_o
);

  if (LINE_W != BCH_DATA_W || MRAM_CHECK_W != BCH_CHECK_W) begin : gen_width_check
    $error("bt_ecc_bch_enc: line widths differ from the BCH tables");
  end

  always_comb begin
    for (int j = 0; j < MRAM_CHECK_W; j++) begin
      check_o[j] = ^(data_i & ENCODE_MASK[j]);
    end
  end

endmodule
