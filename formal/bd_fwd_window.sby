[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 8

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --top bd_fwd_window_formal bd_pkg.sv bd_fwd_window.sv bd_fwd_window_formal.sv
prep -top bd_fwd_window_formal

[files]
../rtl/bd_pkg.sv
../rtl/bd_crc_table.svh
../rtl/fwd/bd_fwd_window.sv
bd_fwd_window_formal.sv
