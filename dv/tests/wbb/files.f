-Irtl
rtl/bd_pkg.sv
rtl/if/bd_cfg_if.sv
rtl/if/bd_err_if.sv
rtl/if/bd_fab_rx_if.sv
rtl/if/bd_fab_tx_if.sv
rtl/if/bd_lookup_if.sv
rtl/if/bd_wake_if.sv
rtl/if/bd_wbb_alloc_if.sv
rtl/if/bd_wbb_read_if.sv
dv/models/fakeram7_64x256.sv
rtl/ram/bd_ram_sp.sv
rtl/common/bd_rr_arb.sv
rtl/wbb/bd_wbb.sv
rtl/wbb/bd_wbb_chk.sv
dv/bind/bd_cover_wbb.sv
dv/tests/common/bd_unit_pkg.sv
dv/tests/wbb/tb.sv
