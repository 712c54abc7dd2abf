rtl/pkg/bt_pkg.sv
rtl/regs/bt_regs_counters.sv
rtl/regs/bt_regs.sv
rtl/regs/bt_regs_checker.sv
-f dv/lib.f
dv/regs/tb_regs.sv
