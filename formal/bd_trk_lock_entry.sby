[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top bd_trk_lock_entry_formal bd_pkg.sv bd_trk_pkg.sv bd_trk_entry.sv bd_trk_lock_entry_formal.sv
prep -top bd_trk_lock_entry_formal

[files]
../rtl/bd_pkg.sv
../rtl/bd_crc_table.svh
../rtl/trk/bd_trk_pkg.sv
../rtl/trk/bd_trk_entry.sv
bd_trk_lock_entry_formal.sv
