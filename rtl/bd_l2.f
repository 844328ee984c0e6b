-Irtl
rtl/bd_pkg.sv
rtl/rac/bd_rac_pkg.sv
rtl/if/bd_bank_pipe_if.sv
rtl/if/bd_cfg_if.sv
rtl/if/bd_err_if.sv
rtl/if/bd_evt_if.sv
rtl/if/bd_fab_rx_if.sv
rtl/if/bd_fab_tx_if.sv
rtl/if/bd_line_hold_if.sv
rtl/if/bd_fwd_data_if.sv
rtl/if/bd_init_if.sv
rtl/if/bd_lookup_if.sv
rtl/if/bd_pass_if.sv
rtl/if/bd_pass_ctl_if.sv
rtl/if/bd_snp_data_if.sv
rtl/if/bd_req_if.sv
rtl/if/bd_rsp_if.sv
rtl/if/bd_snp_if.sv
rtl/if/bd_srsp_if.sv
rtl/if/bd_srsp_ctl_if.sv
rtl/if/bd_trk_alloc_if.sv
rtl/if/bd_wake_if.sv
rtl/if/bd_wbb_alloc_if.sv
rtl/if/bd_wbb_read_if.sv
rtl/if/bd_fwd_intake_if.sv
rtl/if/bd_fwd_recall_if.sv
rtl/if/bd_fwd_answer_if.sv
rtl/if/bd_rac_state_if.sv
rtl/if/bd_rac_ans_if.sv
rtl/if/bd_rac_fin_if.sv
rtl/common/bd_fifo.sv
rtl/common/bd_rr_arb.sv
rtl/ram/bd_ram_sp.sv
rtl/ram/bd_ram_1r1w.sv
rtl/ecc/bd_secded_enc.sv
rtl/ecc/bd_secded_dec.sv
rtl/io/bd_core_srsp.sv
rtl/io/bd_core_ingress.sv
rtl/io/bd_rsp_buffer.sv
rtl/io/bd_core_egress.sv
rtl/io/bd_fab_in.sv
rtl/io/bd_fab_out.sv
rtl/bank/bd_data_array.sv
rtl/bank/bd_tag_array.sv
rtl/bank/bd_dir_array.sv
rtl/bank/bd_bank_plru.sv
rtl/bank/bd_bank_arb.sv
rtl/bank/bd_bank_decode.sv
rtl/bank/bd_bank_front.sv
rtl/bank/bd_bank_back.sv
rtl/bank/bd_bank.sv
rtl/trk/bd_trk_pkg.sv
rtl/trk/bd_trk_age.sv
rtl/trk/bd_trk_oldest.sv
rtl/trk/bd_trk_entry.sv
rtl/trk/bd_trk_lookup.sv
rtl/trk/bd_trk_pass.sv
rtl/trk/bd_trk_release.sv
rtl/trk/bd_trk_snoop.sv
rtl/trk/bd_trk_srsp.sv
rtl/trk/bd_tracker.sv
rtl/trk/bd_snp_data.sv
rtl/rac/bd_rac_backoff.sv
rtl/rac/bd_rac_req.sv
rtl/rac/bd_rac_check.sv
rtl/rac/bd_rac_fill.sv
rtl/rac/bd_rac.sv
rtl/wbb/bd_wbb.sv
rtl/fwd/bd_fwd_window.sv
rtl/fwd/bd_fwd_intake.sv
rtl/fwd/bd_fwd_recall.sv
rtl/fwd/bd_fwd_answer.sv
rtl/fwd/bd_fwd.sv
rtl/regs/bd_err_log.sv
rtl/regs/bd_reset_ctl.sv
rtl/regs/bd_regs.sv
rtl/bd_l2.sv
