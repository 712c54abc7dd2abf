rtl/pkg/bt_pkg.sv
rtl/if/bt_bank_port_if.sv
rtl/if/bt_mem_if.sv
rtl/if/bt_mram_if.sv
rtl/if/bt_place_if.sv
rtl/if/bt_pwr_if.sv
rtl/if/bt_maint_if.sv
-f rtl/lib.f
-f dv/models.f
-f rtl/ecc/ecc.f
-f rtl/mramc/mramc.f
-f rtl/maint/maint.f
-f rtl/bank/bank.f
-f dv/lib.f
rtl/pwr/bt_pwr_gate.sv
+incdir+dv/bank
dv/bank/tb_bank_pkg.sv
dv/bank/tb_bank_memory.sv
dv/bank/tb_bank.sv
