-Irtl
rtl/bd_pkg.sv
dv/tests/common/bd_unit_pkg.sv
rtl/if/bd_init_if.sv
rtl/if/bd_req_if.sv
rtl/if/bd_pass_if.sv
rtl/if/bd_trk_alloc_if.sv
rtl/if/bd_srsp_if.sv
rtl/if/bd_evt_if.sv
rtl/if/bd_err_if.sv
rtl/common/bd_fifo.sv
rtl/common/bd_fifo_chk.sv
rtl/common/bd_rr_arb.sv
rtl/common/bd_rr_arb_chk.sv
rtl/io/bd_core_srsp.sv
rtl/io/bd_core_ingress.sv
rtl/io/bd_core_srsp_chk.sv
rtl/io/bd_core_ingress_chk.sv
dv/tests/io_core_ingress/tb.sv
