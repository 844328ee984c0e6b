-Irtl
rtl/bd_pkg.sv
rtl/if/bd_srsp_if.sv
rtl/if/bd_snp_data_if.sv
dv/models/fakeregfile_64x64.sv
rtl/ram/bd_ram_1r1w.sv
rtl/trk/bd_snp_data.sv
rtl/trk/bd_snp_data_chk.sv
dv/tests/common/bd_unit_pkg.sv
dv/tests/snp_data/tb.sv
