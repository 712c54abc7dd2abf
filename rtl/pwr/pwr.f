rtl/top/bt_flop_fifo.sv
rtl/top/bt_flop_fifo_checker.sv
rtl/pwr/bt_pwr_pkg.sv
rtl/pwr/bt_pwr_crc32.sv
rtl/pwr/bt_pwr_gate.sv
rtl/pwr/bt_pwr_walk.sv
rtl/pwr/bt_pwr_pair.sv
rtl/pwr/bt_pwr_slot.sv
rtl/pwr/bt_pwr_shadow_checkpoint.sv
rtl/pwr/bt_pwr_shadow_restore.sv
rtl/pwr/bt_pwr_shadow.sv
rtl/pwr/bt_pwr.sv
rtl/pwr/bt_pwr_checker.sv
rtl/pwr/bt_pwr_shadow_checker.sv
rtl/pwr/bt_pwr_bind.sv
rtl/pwr/bt_pwr_cover.sv
rtl/pwr/bt_pwr_pair_cover.sv
rtl/pwr/bt_pwr_shadow_cover.sv
rtl/pwr/bt_pwr_gate_cover.sv
rtl/pwr/bt_pwr_cover_bind.sv
