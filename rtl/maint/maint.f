rtl/maint/bt_maint_atomic.sv
rtl/maint/bt_maint.sv
rtl/maint/bt_maint_checker.sv
rtl/maint/bt_maint_cover.sv
rtl/maint/bt_maint_cover_bind.sv
