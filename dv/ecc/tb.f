rtl/pkg/bt_pkg.sv
-f rtl/ecc/ecc.f
dv/ecc/tb_ecc_secded.sv
dv/ecc/tb_ecc.sv
