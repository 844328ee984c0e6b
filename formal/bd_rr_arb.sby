[tasks]
prove_n4 prove n4
prove_n4_hold prove n4_hold
prove_n5 prove n5
cover_n4 cover n4
cover_n4_hold cover n4_hold

[options]
prove: mode prove
cover: mode cover
cover: depth 10

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
n4: read_slang --top bd_rr_arb_formal -G N=4 -G HOLD=0 bd_rr_arb.sv bd_rr_arb_formal.sv
n4_hold: read_slang --top bd_rr_arb_formal -G N=4 -G HOLD=1 bd_rr_arb.sv bd_rr_arb_formal.sv
n5: read_slang --top bd_rr_arb_formal -G N=5 -G HOLD=1 bd_rr_arb.sv bd_rr_arb_formal.sv
prep -top bd_rr_arb_formal

[files]
../rtl/common/bd_rr_arb.sv
bd_rr_arb_formal.sv
