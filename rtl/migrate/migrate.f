rtl/pkg/bt_pkg.sv
rtl/if/bt_migrate_if.sv
rtl/migrate/bt_migrate_pkg.sv
rtl/migrate/bt_migrate.sv
rtl/migrate/bt_migrate_checker.sv
rtl/migrate/bt_migrate_bind.sv
rtl/migrate/bt_migrate_cover.sv
rtl/migrate/bt_migrate_cover_bind.sv
