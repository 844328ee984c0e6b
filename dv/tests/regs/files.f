-Irtl
rtl/bd_pkg.sv
rtl/if/bd_cfg_if.sv
rtl/if/bd_err_if.sv
rtl/if/bd_fab_rx_if.sv
rtl/if/bd_fab_tx_if.sv
rtl/if/bd_init_if.sv
rtl/regs/bd_err_log.sv
rtl/regs/bd_err_log_chk.sv
rtl/regs/bd_regs.sv
rtl/regs/bd_regs_chk.sv
rtl/regs/bd_reset_ctl.sv
rtl/regs/bd_reset_ctl_chk.sv
dv/bind/bd_regs_bind.sv
dv/bind/bd_cover_log.sv
dv/tests/common/bd_unit_pkg.sv
dv/tests/regs/tb.sv
