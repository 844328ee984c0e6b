dv/tests/common/bd_unit_pkg.sv
rtl/ram/bd_ram_sp.sv
rtl/ram/bd_ram_1r1w.sv
rtl/ram/bd_ram_sp_chk.sv
rtl/ram/bd_ram_1r1w_chk.sv
dv/models/fakeram7_2048x39.sv
dv/models/fakeram7_256x256.sv
dv/models/fakeram7_256x34.sv
dv/models/fakeram7_256x32.sv
dv/models/fakeram7_128x64.sv
dv/models/fakeram7_64x256.sv
dv/models/fakeregfile_128x64.sv
dv/models/fakeregfile_64x64.sv
dv/models/fakeregfile_32x46.sv
dv/bind/bd_ram_bind.sv
dv/tests/ram/ram_sp_case.sv
dv/tests/ram/ram_1r1w_case.sv
dv/tests/ram/tb.sv
