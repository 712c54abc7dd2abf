-f rtl/bt_l2.f
-f dv/models.f
-f dv/lib.f
+incdir+dv/top
dv/ref/bt_ref_pkg.sv
dv/ref/bt_ref_place_pkg.sv
dv/top/bt_l1_bfm.sv
dv/top/bt_axi_mem_bfm.sv
dv/top/bt_apb_bfm.sv
dv/top/bt_pwr_bfm.sv
dv/energy/tb_energy.sv
