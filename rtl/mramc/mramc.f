rtl/mramc/bt_mramc_pkg.sv
rtl/mramc/bt_mramc_fifo.sv
rtl/mramc/bt_mramc_subarray.sv
rtl/mramc/bt_mramc_read.sv
rtl/mramc/bt_mramc.sv
rtl/mramc/bt_mramc_fifo_checker.sv
rtl/mramc/bt_mramc_subarray_checker.sv
rtl/mramc/bt_mramc_checker.sv
rtl/mramc/bt_mramc_read_checker.sv
rtl/mramc/bt_mramc_bind.sv
rtl/mramc/bt_mramc_cover.sv
rtl/mramc/bt_mramc_cover_bind.sv
