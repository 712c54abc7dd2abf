-f rtl/lib.f
-f rtl/ecc/ecc.f
rtl/if/bt_pwr_if.sv
-f rtl/pwr/pwr.f
dv/lib/bt_tb_pkg.sv
dv/ref/bt_ref_bch_pkg.sv
dv/lib/bt_tb_watchdog.sv
dv/pwr/tb_pwr_bank.sv
dv/pwr/tb_pwr.sv
dv/pwr/tb_pwr_small.sv
