-Irtl
rtl/bd_pkg.sv
dv/tests/common/bd_unit_pkg.sv
rtl/if/bd_trk_alloc_if.sv
rtl/if/bd_lookup_if.sv
rtl/if/bd_evt_if.sv
rtl/if/bd_pass_ctl_if.sv
rtl/if/bd_snp_if.sv
rtl/if/bd_srsp_if.sv
rtl/if/bd_srsp_ctl_if.sv
rtl/if/bd_snp_data_if.sv
rtl/if/bd_wake_if.sv
rtl/if/bd_err_if.sv
rtl/common/bd_rr_arb.sv
rtl/ram/bd_ram_1r1w.sv
dv/models/fakeregfile_64x64.sv
rtl/trk/bd_trk_pkg.sv
rtl/trk/bd_trk_entry.sv
rtl/trk/bd_trk_lookup.sv
rtl/trk/bd_trk_age.sv
rtl/trk/bd_trk_oldest.sv
rtl/trk/bd_trk_release.sv
rtl/trk/bd_trk_snoop.sv
rtl/trk/bd_trk_srsp.sv
rtl/trk/bd_trk_pass.sv
rtl/trk/bd_tracker.sv
rtl/trk/bd_tracker_chk.sv
rtl/trk/bd_trk_lock_holders.sv
rtl/trk/bd_trk_lock_chk.sv
rtl/trk/bd_trk_late_wait.sv
rtl/trk/bd_trk_release_chk.sv
rtl/trk/bd_snp_data.sv
rtl/trk/bd_snp_data_chk.sv
dv/tests/tracker/tb.sv
