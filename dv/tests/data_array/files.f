-Irtl
rtl/bd_pkg.sv
rtl/if/bd_cfg_if.sv
rtl/ecc/bd_secded_enc.sv
rtl/ecc/bd_secded_dec.sv
rtl/ram/bd_ram_sp.sv
rtl/ram/bd_ram_sp_chk.sv
rtl/ram/bd_ram_1r1w.sv
rtl/ram/bd_ram_1r1w_chk.sv
rtl/bank/bd_data_array.sv
rtl/bank/bd_data_array_chk.sv
dv/models/fakeram7_2048x39.sv
dv/models/fakeram7_256x256.sv
dv/models/fakeram7_256x34.sv
dv/models/fakeram7_256x32.sv
dv/models/fakeram7_128x64.sv
dv/models/fakeram7_64x256.sv
dv/bind/bd_ram_bind.sv
dv/bind/bd_data_array_bind.sv
dv/bind/bd_cover_ecc.sv
dv/tests/common/bd_unit_pkg.sv
dv/tests/data_array/tb.sv
