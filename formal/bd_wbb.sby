[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top bd_wbb_formal -G ENTRIES=4 bd_pkg.sv bd_cfg_if.sv bd_err_if.sv bd_fab_rx_if.sv bd_fab_tx_if.sv bd_lookup_if.sv bd_wake_if.sv bd_wbb_alloc_if.sv bd_wbb_read_if.sv bd_ram_sp.sv bd_rr_arb.sv bd_wbb.sv bd_wbb_formal.sv
prep -top bd_wbb_formal
memory_map
opt -fast

[files]
../rtl/bd_pkg.sv
../rtl/bd_crc_table.svh
../rtl/if/bd_cfg_if.sv
../rtl/if/bd_err_if.sv
../rtl/if/bd_fab_rx_if.sv
../rtl/if/bd_fab_tx_if.sv
../rtl/if/bd_lookup_if.sv
../rtl/if/bd_wake_if.sv
../rtl/if/bd_wbb_alloc_if.sv
../rtl/if/bd_wbb_read_if.sv
../rtl/ram/bd_ram_sp.sv
../rtl/common/bd_rr_arb.sv
../rtl/wbb/bd_wbb.sv
bd_wbb_formal.sv
