[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 8

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D BD_CORE_W=1 -D BD_TXN_ID_W=1 -D BD_PA_W=22 --top bd_tracker_lock_formal bd_pkg.sv bd_trk_alloc_if.sv bd_lookup_if.sv bd_evt_if.sv bd_pass_ctl_if.sv bd_snp_if.sv bd_srsp_ctl_if.sv bd_snp_data_if.sv bd_wake_if.sv bd_err_if.sv bd_rr_arb.sv bd_trk_pkg.sv bd_trk_entry.sv bd_trk_lookup.sv bd_trk_age.sv bd_trk_oldest.sv bd_trk_release.sv bd_trk_snoop.sv bd_trk_srsp.sv bd_trk_pass.sv bd_tracker.sv bd_trk_lock_holders.sv bd_tracker_lock_formal.sv
prep -top bd_tracker_lock_formal
memory_map
opt -fast
simplemap t:*dff*
opt_clean

[files]
../rtl/bd_pkg.sv
../rtl/bd_crc_table.svh
../rtl/if/bd_trk_alloc_if.sv
../rtl/if/bd_lookup_if.sv
../rtl/if/bd_evt_if.sv
../rtl/if/bd_pass_ctl_if.sv
../rtl/if/bd_snp_if.sv
../rtl/if/bd_srsp_ctl_if.sv
../rtl/if/bd_snp_data_if.sv
../rtl/if/bd_wake_if.sv
../rtl/if/bd_err_if.sv
../rtl/common/bd_rr_arb.sv
../rtl/trk/bd_trk_pkg.sv
../rtl/trk/bd_trk_entry.sv
../rtl/trk/bd_trk_lookup.sv
../rtl/trk/bd_trk_age.sv
../rtl/trk/bd_trk_oldest.sv
../rtl/trk/bd_trk_release.sv
../rtl/trk/bd_trk_snoop.sv
../rtl/trk/bd_trk_srsp.sv
../rtl/trk/bd_trk_pass.sv
../rtl/trk/bd_tracker.sv
../rtl/trk/bd_trk_lock_holders.sv
bd_tracker_lock_formal.sv
