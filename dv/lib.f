dv/lib/bt_tb_pkg.sv
dv/lib/bt_tb_watchdog.sv
