[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang bt_pkg.sv bt_mramc_pkg.sv bt_mram_macro_formal.sv bt_mramc_fifo.sv bt_mramc_subarray.sv bt_mramc_subarray_formal.sv -D WRITE_BOUND_ONLY --top bt_mramc_subarray_formal
prep -top bt_mramc_subarray_formal
setundef -undriven -anyseq

[files]
rtl/pkg/bt_pkg.sv
rtl/mramc/bt_mramc_pkg.sv
dv/formal/bt_mram_macro_formal.sv
rtl/mramc/bt_mramc_fifo.sv
rtl/mramc/bt_mramc_subarray.sv
dv/formal/bt_mramc_subarray_formal.sv
