[tasks]
prove_d2 prove d2
prove_d4 prove d4
cover_d2 cover d2

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
d2: read_slang --top bd_srsp_port_formal -G DEPTH=2 bd_pkg.sv bd_fifo.sv bd_core_srsp.sv bd_srsp_port_formal.sv
d4: read_slang --top bd_srsp_port_formal -G DEPTH=4 bd_pkg.sv bd_fifo.sv bd_core_srsp.sv bd_srsp_port_formal.sv
prep -top bd_srsp_port_formal

[files]
../rtl/bd_pkg.sv
../rtl/bd_crc_table.svh
../rtl/common/bd_fifo.sv
../rtl/io/bd_core_srsp.sv
bd_srsp_port_formal.sv
