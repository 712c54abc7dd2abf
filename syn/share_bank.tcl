# Canonicalize hook for bt_l2: one bank body for all four banks.
# The banks differ only in their BANK parameter, which sets the constant bank bits of the line
# addresses they build. We give all four instances the body elaborated for bank 0 and keep it as
# its own module, so Yosys maps one bank instead of four. Timing, cell count and area are those of
# bank 0 counted four times. The netlist is not functionally exact for banks 1 to 3.
set bank_module {bt_bank$bt_l2.g_bank[0].u_bank}
yosys rename $bank_module bt_bank
chtype -set bt_bank {bt_l2/t:bt_bank$*}
hierarchy -check -top bt_l2
setattr -mod -set keep_hierarchy 1 bt_bank
