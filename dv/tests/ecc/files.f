-Irtl
rtl/bd_pkg.sv
rtl/ecc/bd_secded_enc.sv
rtl/ecc/bd_secded_dec.sv
dv/tests/common/bd_unit_pkg.sv
dv/tests/ecc/tb.sv
