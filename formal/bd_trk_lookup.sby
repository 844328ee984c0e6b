[tasks]
prove
cover

[options]
prove: mode prove

cover: mode cover
cover: depth 5

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top bd_trk_lookup_formal bd_pkg.sv bd_lookup_if.sv bd_trk_pkg.sv bd_trk_lookup.sv bd_trk_lookup_formal.sv
prep -top bd_trk_lookup_formal

[files]
../rtl/bd_pkg.sv
../rtl/bd_crc_table.svh
../rtl/if/bd_lookup_if.sv
../rtl/trk/bd_trk_pkg.sv
../rtl/trk/bd_trk_lookup.sv
bd_trk_lookup_formal.sv
