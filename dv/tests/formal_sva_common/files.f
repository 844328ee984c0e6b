-Irtl
dv/tests/common/bd_unit_pkg.sv
rtl/common/bd_fifo.sv
rtl/common/bd_rr_arb.sv
dv/tests/formal_sva_common/bd_common_sva.sv
dv/tests/formal_sva_common/tb.sv
