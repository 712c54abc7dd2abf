# ONE BANK BODY
# read_slang elaborates each bank instance as a module of its own, although the four bodies are
# the same (the bank index is the bank_id port, tied off in bt_l2). All four instances get the
# body of bank 0, kept as its own module, so Yosys maps one bank instead of four. The bank index
# stays a port of that body, so the netlist is exact for every bank.
set bank_module {bt_bank$bt_l2.g_bank[0].u_bank}
yosys rename $bank_module bt_bank
chtype -set bt_bank {bt_l2/t:bt_bank$*}
hierarchy -check -top bt_l2
setattr -mod -set keep_hierarchy 1 bt_bank
