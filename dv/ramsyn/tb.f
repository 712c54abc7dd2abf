// The wrappers are read with SYNTHESIS defined, so they build their synthesis views on the
// macro and cell models below. The SRAM and MRAM models beside them are the simulation views.
+define+SYNTHESIS
rtl/pkg/bt_pkg.sv
rtl/lib/bt_macro_pkg.sv
rtl/lib/bt_ram_sp_macro.sv
rtl/lib/bt_ram_1r1w_macro.sv
rtl/lib/bt_mram_sram.sv
rtl/lib/bt_ram_sp.sv
rtl/lib/bt_ram_1r1w.sv
rtl/lib/bt_mram_macro.sv
dv/ramsyn/macro_models.sv
dv/ramsyn/cell_models.sv
-f dv/lib.f
dv/ramsyn/tb_ramsyn_sp.sv
dv/ramsyn/tb_ramsyn_1r1w.sv
dv/ramsyn/tb_ramsyn_mram.sv
dv/ramsyn/tb_ramsyn.sv
