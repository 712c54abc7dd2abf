# ONE BANK BODY
# The banks differ only in BANK, which sets constant bank bits in the line addresses they build.
# All four instances get the body elaborated for bank 0, kept as its own module, so Yosys maps one
# bank instead of four. Cells, area and timing are those of bank 0 counted four times, and the
# netlist is not functionally exact for banks 1 to 3.
set bank_module {bt_bank$bt_l2.g_bank[0].u_bank}
yosys rename $bank_module bt_bank
chtype -set bt_bank {bt_l2/t:bt_bank$*}
hierarchy -check -top bt_l2
setattr -mod -set keep_hierarchy 1 bt_bank
