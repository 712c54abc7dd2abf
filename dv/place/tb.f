rtl/pkg/bt_pkg.sv
rtl/if/bt_place_if.sv
-f rtl/lib.f
-f rtl/place/place.f
-f dv/lib.f
dv/ref/bt_ref_place_pkg.sv
dv/place/tb_place.sv
