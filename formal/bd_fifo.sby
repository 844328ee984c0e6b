[tasks]
prove_d3 prove d3
prove_d4 prove d4
cover_d3 cover d3

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
d3: read_slang --top bd_fifo_formal -G DEPTH=3 bd_fifo.sv bd_fifo_formal.sv
d4: read_slang --top bd_fifo_formal -G DEPTH=4 bd_fifo.sv bd_fifo_formal.sv
prep -top bd_fifo_formal

[files]
../rtl/common/bd_fifo.sv
bd_fifo_formal.sv
