-f rtl/migrate/migrate.f
dv/migrate/bt_migrate_flat.sv
