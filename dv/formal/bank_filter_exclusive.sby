[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang bt_pkg.sv bt_place_pkg.sv bt_migrate_pkg.sv bt_bank_pkg.sv bt_bank_victim.sv bt_bank_step.sv bt_bank_complete.sv bt_bank_request.sv bt_bank_migration.sv bt_bank_flow_if.sv bt_bank_lookup.sv bt_bank_outcome.sv bt_bank_decide.sv bt_bank_decide_formal.sv --top bt_bank_decide -G SETS=16
prep -top bt_bank_decide

[files]
rtl/pkg/bt_pkg.sv
rtl/place/bt_place_pkg.sv
rtl/migrate/bt_migrate_pkg.sv
rtl/bank/bt_bank_pkg.sv
rtl/bank/bt_bank_victim.sv
rtl/bank/bt_bank_step.sv
rtl/bank/bt_bank_complete.sv
rtl/bank/bt_bank_request.sv
rtl/bank/bt_bank_migration.sv
rtl/bank/bt_bank_flow_if.sv
rtl/bank/bt_bank_lookup.sv
rtl/bank/bt_bank_outcome.sv
rtl/bank/bt_bank_decide.sv
dv/formal/bt_bank_decide_formal.sv
