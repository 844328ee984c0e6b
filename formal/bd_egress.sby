[tasks]
prove_b2_d2 prove b2_d2
prove_b4_d2 prove b4_d2
prove_b2_d4 prove b2_d4
prove_b2_d3 prove b2_d3
cover_b2_d2 cover b2_d2
cover_b4_d2 cover b4_d2

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
b2_d2: read_slang --top bd_egress_formal -G NUM_BANKS=2 -G LINES=2 bd_rsp_buffer.sv bd_egress_formal.sv
b4_d2: read_slang --top bd_egress_formal -G NUM_BANKS=4 -G LINES=2 bd_rsp_buffer.sv bd_egress_formal.sv
b2_d4: read_slang --top bd_egress_formal -G NUM_BANKS=2 -G LINES=4 bd_rsp_buffer.sv bd_egress_formal.sv
b2_d3: read_slang --top bd_egress_formal -G NUM_BANKS=2 -G LINES=3 bd_rsp_buffer.sv bd_egress_formal.sv
prep -top bd_egress_formal

[files]
../rtl/io/bd_rsp_buffer.sv
bd_egress_formal.sv
