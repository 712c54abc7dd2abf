-f rtl/lib.f
-f dv/models.f
-f dv/lib.f
dv/lib_tb/tb_ram.sv
