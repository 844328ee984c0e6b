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
read_slang --top bd_err_log_formal bd_pkg.sv bd_err_log.sv bd_err_log_formal.sv
prep -top bd_err_log_formal

[files]
../rtl/bd_pkg.sv
../rtl/bd_crc_table.svh
../rtl/regs/bd_err_log.sv
bd_err_log_formal.sv
