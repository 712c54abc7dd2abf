syn/macro_blackboxes.sv
dv/models/bt_sram_sp_array.sv
dv/models/bt_sram_1r1w_array.sv
dv/models/bt_icg_cell.sv
