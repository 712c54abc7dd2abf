-f rtl/migrate/migrate.f
-f dv/lib.f
dv/migrate/tb_migrate.sv
