[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang bt_pkg.sv bt_bank_pkg.sv bt_bank_replay.sv bt_bank_replay_formal.sv --top bt_bank_replay_formal
prep -top bt_bank_replay_formal

[files]
rtl/pkg/bt_pkg.sv
rtl/bank/bt_bank_pkg.sv
rtl/bank/bt_bank_replay.sv
dv/formal/bt_bank_replay_formal.sv
