-Irtl
rtl/bd_pkg.sv
dv/tests/crc/tb.sv
