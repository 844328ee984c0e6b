-Irtl
rtl/bd_pkg.sv
dv/tlm/bd_tlm_mon.sv
dv/tests/tlm_selftest/tb.sv
