rtl/maint/bt_maint_atomic.sv
