rtl/common/bd_fifo_chk.sv
rtl/common/bd_rr_arb_chk.sv
rtl/ram/bd_ram_sp_chk.sv
rtl/ram/bd_ram_1r1w_chk.sv
rtl/io/bd_core_srsp_chk.sv
rtl/io/bd_core_ingress_chk.sv
rtl/io/bd_core_egress_chk.sv
rtl/io/bd_fab_in_chk.sv
rtl/io/bd_fab_out_chk.sv
rtl/bank/bd_bank_chk.sv
rtl/bank/bd_data_array_chk.sv
rtl/trk/bd_tracker_chk.sv
rtl/trk/bd_trk_lock_holders.sv
rtl/trk/bd_trk_lock_chk.sv
rtl/trk/bd_trk_late_wait.sv
rtl/trk/bd_trk_release_chk.sv
rtl/trk/bd_snp_data_chk.sv
rtl/rac/bd_rac_chk.sv
rtl/wbb/bd_wbb_chk.sv
rtl/fwd/bd_fwd_chk.sv
rtl/regs/bd_err_log_chk.sv
rtl/regs/bd_regs_chk.sv
rtl/regs/bd_reset_ctl_chk.sv
dv/bind/bd_ram_bind.sv
dv/bind/bd_data_array_bind.sv
dv/bind/bd_regs_bind.sv
dv/bind/bd_bank_bind.sv
dv/bind/bd_lemma_chk.sv
dv/bind/bd_cover_top.sv
dv/bind/bd_cover_log.sv
dv/bind/bd_cover_wbb.sv
dv/bind/bd_cover_ecc.sv
dv/bind/bd_cover_fwd_window.sv
