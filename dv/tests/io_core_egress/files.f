-Irtl
rtl/bd_pkg.sv
dv/tests/common/bd_unit_pkg.sv
rtl/if/bd_rsp_if.sv
rtl/if/bd_snp_if.sv
rtl/common/bd_fifo.sv
rtl/common/bd_fifo_chk.sv
rtl/common/bd_rr_arb.sv
rtl/common/bd_rr_arb_chk.sv
rtl/io/bd_rsp_buffer.sv
rtl/io/bd_core_egress.sv
rtl/io/bd_core_egress_chk.sv
dv/tests/io_core_egress/tb.sv
