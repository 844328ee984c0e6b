-Irtl
rtl/bd_pkg.sv
rtl/if/bd_bank_pipe_if.sv
rtl/if/bd_cfg_if.sv
rtl/if/bd_err_if.sv
rtl/if/bd_evt_if.sv
rtl/if/bd_fwd_data_if.sv
rtl/if/bd_init_if.sv
rtl/if/bd_lookup_if.sv
rtl/if/bd_pass_if.sv
rtl/if/bd_req_if.sv
rtl/if/bd_rsp_if.sv
rtl/if/bd_wbb_alloc_if.sv
rtl/ram/bd_ram_sp.sv
rtl/ram/bd_ram_1r1w.sv
dv/models/fakeram7_2048x39.sv
dv/models/fakeram7_256x256.sv
dv/models/fakeram7_256x34.sv
dv/models/fakeram7_256x32.sv
dv/models/fakeram7_128x64.sv
dv/models/fakeram7_64x256.sv
dv/models/fakeregfile_128x64.sv
dv/models/fakeregfile_64x64.sv
dv/models/fakeregfile_32x46.sv
rtl/ecc/bd_secded_enc.sv
rtl/ecc/bd_secded_dec.sv
rtl/bank/bd_data_array.sv
rtl/bank/bd_tag_array.sv
rtl/bank/bd_dir_array.sv
rtl/bank/bd_bank_plru.sv
rtl/bank/bd_bank_arb.sv
rtl/bank/bd_bank_decode.sv
rtl/bank/bd_bank_front.sv
rtl/bank/bd_bank_back.sv
rtl/bank/bd_bank.sv
rtl/bank/bd_bank_chk.sv
dv/bind/bd_bank_bind.sv
dv/tests/bank/bank_ref_pkg.sv
dv/tests/common/bd_unit_pkg.sv
dv/tests/bank/tb.sv
