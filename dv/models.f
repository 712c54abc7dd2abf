dv/models/bt_sram_inject_pkg.sv
dv/models/bt_sram_sp_array.sv
dv/models/bt_sram_1r1w_array.sv
dv/models/bt_icg_cell.sv
dv/models/bt_mram_inject_pkg.sv
dv/models/bt_mram_array.sv
