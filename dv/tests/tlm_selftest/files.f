-Irtl
rtl/bd_pkg.sv
dv/tests/common/bd_unit_pkg.sv
dv/tlm/bd_tlm_mon.sv
dv/tests/tlm_selftest/tb.sv
