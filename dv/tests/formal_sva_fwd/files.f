-Irtl
rtl/bd_pkg.sv
rtl/if/bd_cfg_if.sv
rtl/if/bd_err_if.sv
rtl/if/bd_evt_if.sv
rtl/if/bd_fab_rx_if.sv
rtl/if/bd_fab_tx_if.sv
rtl/if/bd_fwd_data_if.sv
rtl/if/bd_lookup_if.sv
rtl/if/bd_pass_if.sv
rtl/if/bd_snp_if.sv
rtl/if/bd_srsp_if.sv
rtl/if/bd_wake_if.sv
rtl/if/bd_wbb_read_if.sv
rtl/if/bd_fwd_intake_if.sv
rtl/if/bd_fwd_recall_if.sv
rtl/if/bd_fwd_answer_if.sv
dv/models/fakeregfile_32x46.sv
rtl/ram/bd_ram_1r1w.sv
rtl/common/bd_rr_arb.sv
rtl/fwd/bd_fwd_window.sv
rtl/fwd/bd_fwd_intake.sv
rtl/fwd/bd_fwd_recall.sv
rtl/fwd/bd_fwd_answer.sv
rtl/fwd/bd_fwd.sv
rtl/fwd/bd_fwd_chk.sv
dv/tests/formal_sva_fwd/bd_fwd_window_sva.sv
dv/tests/common/bd_unit_pkg.sv
dv/tests/fwd/tb.sv
