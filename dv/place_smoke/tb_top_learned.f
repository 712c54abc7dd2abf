-f dv/top/tb_small.f
dv/place_smoke/tb_learned_mode.sv
