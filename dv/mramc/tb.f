rtl/pkg/bt_pkg.sv
rtl/ecc/bt_ecc_bch_tables_pkg.sv
rtl/ecc/bt_ecc_bch_enc.sv
rtl/ecc/bt_ecc_bch_dec.sv
rtl/if/bt_mram_if.sv
rtl/lib/bt_ram_1r1w.sv
dv/models/bt_sram_inject_pkg.sv
dv/models/bt_sram_1r1w_array.sv
dv/models/bt_mram_inject_pkg.sv
dv/models/bt_mram_array.sv
rtl/lib/bt_mram_macro.sv
rtl/mramc/bt_mramc_pkg.sv
rtl/mramc/bt_mramc_fifo.sv
rtl/mramc/bt_mramc_subarray.sv
rtl/mramc/bt_mramc_read.sv
rtl/mramc/bt_mramc.sv
rtl/mramc/bt_mramc_checker.sv
rtl/mramc/bt_mramc_read_checker.sv
rtl/mramc/bt_mramc_subarray_checker.sv
rtl/mramc/bt_mramc_fifo_checker.sv
rtl/mramc/bt_mramc_bind.sv
rtl/mramc/bt_mramc_cover.sv
rtl/mramc/bt_mramc_cover_bind.sv
dv/mramc/tb_mramc_ref.sv
dv/mramc/tb_mramc.sv
dv/mramc/tb_mramc_small.sv
