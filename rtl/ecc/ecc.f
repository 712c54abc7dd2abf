rtl/pkg/bt_pkg.sv
rtl/ecc/bt_ecc_pkg.sv
rtl/ecc/bt_ecc_bch_tables_pkg.sv
rtl/ecc/bt_ecc_secded_enc.sv
rtl/ecc/bt_ecc_secded_dec.sv
rtl/ecc/bt_ecc_bch_enc.sv
rtl/ecc/bt_ecc_bch_dec.sv
rtl/ecc/bt_ecc_bch_dec_checker.sv
