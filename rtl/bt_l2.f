rtl/pkg/bt_pkg.sv
rtl/if/bt_bank_port_if.sv
rtl/if/bt_mem_if.sv
rtl/if/bt_mram_if.sv
rtl/if/bt_place_if.sv
rtl/if/bt_pwr_if.sv
rtl/if/bt_maint_if.sv
-f rtl/lib.f
-f rtl/ecc/ecc.f
-f rtl/mramc/mramc.f
-f rtl/maint/maint.f
-f rtl/bank/bank.f
-f rtl/place/place.f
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
rtl/axi/bt_axi_read.sv
rtl/axi/bt_axi_read_checker.sv
rtl/axi/bt_axi_write.sv
rtl/axi/bt_axi_write_checker.sv
rtl/axi/bt_axi.sv
rtl/regs/bt_regs_counters.sv
rtl/regs/bt_regs.sv
rtl/regs/bt_regs_checker.sv
rtl/top/bt_l2.sv
rtl/top/bt_l2_checker.sv
