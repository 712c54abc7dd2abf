rtl/lib/bt_macro_pkg.sv
rtl/lib/bt_ram_sp_macro.sv
rtl/lib/bt_ram_1r1w_macro.sv
rtl/lib/bt_mram_sram.sv
