[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang bt_pkg.sv bt_bank_pkg.sv bt_bank_egress.sv bt_bank_egress_formal.sv --top bt_bank_egress_formal
prep -top bt_bank_egress_formal

[files]
rtl/pkg/bt_pkg.sv
rtl/bank/bt_bank_pkg.sv
rtl/bank/bt_bank_egress.sv
dv/formal/bt_bank_egress_formal.sv
