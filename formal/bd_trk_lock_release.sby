[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 7

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --unroll-limit 100000 --top bd_trk_lock_release_formal bd_pkg.sv bd_trk_pkg.sv bd_rr_arb.sv bd_trk_oldest.sv bd_trk_release.sv bd_trk_late_wait.sv bd_trk_lock_release_formal.sv
prep -top bd_trk_lock_release_formal

[files]
../rtl/bd_pkg.sv
../rtl/bd_crc_table.svh
../rtl/trk/bd_trk_pkg.sv
../rtl/common/bd_rr_arb.sv
../rtl/trk/bd_trk_oldest.sv
../rtl/trk/bd_trk_release.sv
../rtl/trk/bd_trk_late_wait.sv
bd_trk_lock_release_formal.sv
