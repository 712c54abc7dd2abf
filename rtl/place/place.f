rtl/pkg/bt_pkg.sv
rtl/if/bt_place_if.sv
-f rtl/lib.f
rtl/top/bt_rr_arbiter.sv
rtl/top/bt_flop_fifo.sv
rtl/top/bt_flop_fifo_checker.sv
rtl/place/bt_place_pkg.sv
rtl/place/bt_place_terms.sv
rtl/place/bt_place_xbar.sv
rtl/place/bt_place_slice.sv
rtl/place/bt_place_update.sv
rtl/place/bt_place.sv
rtl/place/bt_place_checker.sv
rtl/place/bt_place_slice_checker.sv
rtl/place/bt_place_bind.sv
