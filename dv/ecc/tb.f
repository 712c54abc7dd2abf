rtl/pkg/bt_pkg.sv
-f rtl/ecc/ecc.f
dv/ref/bt_ref_bch_pkg.sv
dv/ecc/tb_ecc_secded.sv
dv/ecc/tb_ecc.sv
