-Irtl
rtl/bd_pkg.sv
rtl/rac/bd_rac_pkg.sv
rtl/if/bd_cfg_if.sv
rtl/if/bd_err_if.sv
rtl/if/bd_evt_if.sv
rtl/if/bd_fab_rx_if.sv
rtl/if/bd_fab_tx_if.sv
rtl/if/bd_line_hold_if.sv
rtl/if/bd_pass_if.sv
rtl/if/bd_rsp_if.sv
rtl/if/bd_wake_if.sv
rtl/if/bd_rac_state_if.sv
rtl/if/bd_rac_ans_if.sv
rtl/if/bd_rac_fin_if.sv
dv/models/fakeregfile_64x64.sv
rtl/ram/bd_ram_1r1w.sv
rtl/common/bd_rr_arb.sv
rtl/rac/bd_rac_backoff.sv
rtl/rac/bd_rac_req.sv
rtl/rac/bd_rac_check.sv
rtl/rac/bd_rac_fill.sv
rtl/rac/bd_rac.sv
rtl/rac/bd_rac_chk.sv
dv/tests/common/bd_unit_pkg.sv
dv/tests/rac/tb.sv
