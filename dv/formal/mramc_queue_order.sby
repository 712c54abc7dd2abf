[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang bt_pkg.sv bt_mram_if.sv bt_mramc_pkg.sv bt_mram_macro_formal.sv bt_mramc_stubs_formal.sv bt_mramc_fifo.sv bt_mramc_subarray.sv bt_mramc.sv bt_mramc_queue_formal.sv -D WITH_ORDER --top bt_mramc_queue_formal
prep -top bt_mramc_queue_formal
memory_map
opt -fast
setundef -undriven -anyseq

[files]
rtl/pkg/bt_pkg.sv
rtl/if/bt_mram_if.sv
rtl/mramc/bt_mramc_pkg.sv
dv/formal/bt_mram_macro_formal.sv
dv/formal/bt_mramc_stubs_formal.sv
rtl/mramc/bt_mramc_fifo.sv
rtl/mramc/bt_mramc_subarray.sv
rtl/mramc/bt_mramc.sv
dv/formal/bt_mramc_queue_formal.sv
