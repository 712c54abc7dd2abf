rtl/pkg/bt_pkg.sv
rtl/lib/bt_ram_sp.sv
rtl/lib/bt_ram_1r1w.sv
rtl/lib/bt_clock_gate.sv
rtl/lib/bt_ram_addr_checker.sv
rtl/lib/bt_ram_bind.sv
rtl/lib/bt_mram_macro.sv
