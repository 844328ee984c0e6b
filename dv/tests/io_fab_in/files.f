-Irtl
rtl/bd_pkg.sv
dv/tests/common/bd_unit_pkg.sv
rtl/if/bd_cfg_if.sv
rtl/if/bd_init_if.sv
rtl/if/bd_fab_rx_if.sv
rtl/if/bd_err_if.sv
rtl/common/bd_fifo.sv
rtl/common/bd_fifo_chk.sv
rtl/io/bd_fab_in.sv
rtl/io/bd_fab_in_chk.sv
dv/tests/io_fab_in/tb.sv
