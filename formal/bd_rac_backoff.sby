[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang --top bd_rac_backoff_formal bd_pkg.sv bd_rac_backoff.sv bd_rac_backoff_formal.sv
prep -top bd_rac_backoff_formal

[files]
../rtl/bd_pkg.sv
../rtl/bd_crc_table.svh
../rtl/rac/bd_rac_backoff.sv
bd_rac_backoff_formal.sv
