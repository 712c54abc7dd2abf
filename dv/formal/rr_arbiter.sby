[options]
mode prove
depth 6

[engines]
abc pdr

[script]
read_slang bt_rr_arbiter.sv bt_rr_arbiter_formal.sv --top bt_rr_arbiter_formal
prep -top bt_rr_arbiter_formal

[files]
rtl/top/bt_rr_arbiter.sv
dv/formal/bt_rr_arbiter_formal.sv
