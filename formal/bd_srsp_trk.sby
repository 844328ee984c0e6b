[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 6

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang --top bd_srsp_trk_formal bd_pkg.sv bd_trk_pkg.sv bd_rr_arb.sv bd_trk_srsp.sv bd_srsp_trk_formal.sv
prep -top bd_srsp_trk_formal
memory_map
opt -fast

[files]
../rtl/bd_pkg.sv
../rtl/bd_crc_table.svh
../rtl/trk/bd_trk_pkg.sv
../rtl/common/bd_rr_arb.sv
../rtl/trk/bd_trk_srsp.sv
bd_srsp_trk_formal.sv
