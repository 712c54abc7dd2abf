[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang bt_pkg.sv bt_bank_pkg.sv bt_mem_if.sv bt_mshr.sv bt_mshr_formal.sv --top bt_mshr_formal -G HAZARD=1
prep -top bt_mshr_formal

[files]
rtl/pkg/bt_pkg.sv
rtl/bank/bt_bank_pkg.sv
rtl/if/bt_mem_if.sv
rtl/bank/bt_mshr.sv
dv/formal/bt_mshr_formal.sv
