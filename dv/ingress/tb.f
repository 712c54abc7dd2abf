rtl/pkg/bt_pkg.sv
rtl/if/bt_bank_port_if.sv
rtl/top/bt_rr_arbiter.sv
rtl/top/bt_flop_fifo.sv
rtl/top/bt_flop_fifo_checker.sv
rtl/ingress/bt_ingress_req_port.sv
rtl/ingress/bt_ingress_req_port_checker.sv
rtl/ingress/bt_ingress_srsp_port.sv
rtl/ingress/bt_ingress_srsp_port_checker.sv
rtl/ingress/bt_ingress_egress.sv
rtl/ingress/bt_ingress_egress_checker.sv
rtl/ingress/bt_ingress_prefetch.sv
rtl/ingress/bt_ingress_prefetch_checker.sv
rtl/ingress/bt_ingress.sv
rtl/ingress/bt_ingress_checker.sv
-f dv/lib.f
dv/ingress/tb_prefetch.sv
