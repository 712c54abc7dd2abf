-f rtl/place/place.f
-f dv/lib.f
dv/place_smoke/tb_place_smoke.sv
