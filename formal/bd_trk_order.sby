[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 10

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top bd_trk_order_formal bd_pkg.sv bd_trk_pkg.sv bd_trk_age.sv bd_trk_oldest.sv bd_trk_order_formal.sv
prep -top bd_trk_order_formal

[files]
../rtl/bd_pkg.sv
../rtl/bd_crc_table.svh
../rtl/trk/bd_trk_pkg.sv
../rtl/trk/bd_trk_age.sv
../rtl/trk/bd_trk_oldest.sv
bd_trk_order_formal.sv
