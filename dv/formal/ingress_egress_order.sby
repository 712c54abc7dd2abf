[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang bt_pkg.sv bt_flop_fifo.sv bt_rr_arbiter.sv bt_ingress_egress.sv bt_ingress_egress_formal.sv --top bt_ingress_egress_formal
prep -top bt_ingress_egress_formal

[files]
rtl/pkg/bt_pkg.sv
rtl/top/bt_flop_fifo.sv
rtl/top/bt_rr_arbiter.sv
rtl/ingress/bt_ingress_egress.sv
dv/formal/bt_ingress_egress_formal.sv
