-f rtl/bt_l2.f
-f dv/models.f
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
