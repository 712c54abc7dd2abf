// Top-level testbench against the bt_l2 netlist. make gate adds the netlist and the ASAP7 cell
// models, which live outside the tree.
rtl/pkg/bt_pkg.sv
rtl/if/bt_place_if.sv
rtl/ecc/bt_ecc_pkg.sv
rtl/ecc/bt_ecc_bch_tables_pkg.sv
rtl/ecc/bt_ecc_bch_enc.sv
dv/models/bt_sram_inject_pkg.sv
dv/models/bt_mram_inject_pkg.sv
+incdir+dv/top
dv/lib/bt_tb_pkg.sv
dv/ref/bt_ref_pkg.sv
dv/ref/bt_ref_bch_pkg.sv
dv/ref/bt_ref_place_pkg.sv
dv/ref/bt_ref_prefetch_pkg.sv
dv/top/bt_l1_bfm.sv
dv/top/bt_axi_mem_bfm.sv
dv/top/bt_apb_bfm.sv
dv/top/bt_pwr_bfm.sv
dv/top/tb_top.sv
dv/gate/bt_l2_gate.sv
dv/gate/bt_gate_bank.sv
dv/gate/asap7_seq_models.sv
dv/ramsyn/macro_models.sv
