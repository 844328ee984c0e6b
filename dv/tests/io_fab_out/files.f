-Irtl
rtl/bd_pkg.sv
dv/tests/common/bd_unit_pkg.sv
rtl/if/bd_cfg_if.sv
rtl/if/bd_fab_tx_if.sv
rtl/if/bd_line_hold_if.sv
rtl/common/bd_fifo.sv
rtl/common/bd_fifo_chk.sv
rtl/common/bd_rr_arb.sv
rtl/common/bd_rr_arb_chk.sv
rtl/io/bd_fab_out.sv
rtl/io/bd_fab_out_chk.sv
dv/tests/io_fab_out/tb.sv
