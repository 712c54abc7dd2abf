rtl/pkg/bt_pkg.sv
rtl/if/bt_maint_if.sv
rtl/maint/bt_maint.sv
rtl/maint/bt_maint_checker.sv
rtl/maint/bt_maint_cover.sv
rtl/maint/bt_maint_cover_bind.sv
-f dv/lib.f
dv/maint/tb_maint.sv
