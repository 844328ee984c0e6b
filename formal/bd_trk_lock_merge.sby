[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 20
cover: mode cover
cover: depth 12

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang --top bd_trk_lock_merge_formal bd_pkg.sv bd_trk_pkg.sv bd_trk_entry.sv bd_trk_lock_merge_formal.sv
prep -top bd_trk_lock_merge_formal

[files]
../rtl/bd_pkg.sv
../rtl/bd_crc_table.svh
../rtl/trk/bd_trk_pkg.sv
../rtl/trk/bd_trk_entry.sv
bd_trk_lock_merge_formal.sv
