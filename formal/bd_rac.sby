[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 16

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D BD_RAC_ENTRIES=4 --top bd_rac_formal bd_pkg.sv bd_rac_pkg.sv bd_cfg_if.sv bd_evt_if.sv bd_fab_tx_if.sv bd_fab_rx_if.sv bd_err_if.sv bd_rac_state_if.sv bd_rac_ans_if.sv bd_rac_fin_if.sv bd_rr_arb.sv bd_rac_backoff.sv bd_rac_req.sv bd_rac_check.sv bd_rac_formal.sv
prep -top bd_rac_formal

[files]
../rtl/bd_pkg.sv
../rtl/bd_crc_table.svh
../rtl/rac/bd_rac_pkg.sv
../rtl/if/bd_cfg_if.sv
../rtl/if/bd_evt_if.sv
../rtl/if/bd_fab_tx_if.sv
../rtl/if/bd_fab_rx_if.sv
../rtl/if/bd_err_if.sv
../rtl/if/bd_rac_state_if.sv
../rtl/if/bd_rac_ans_if.sv
../rtl/if/bd_rac_fin_if.sv
../rtl/common/bd_rr_arb.sv
../rtl/rac/bd_rac_backoff.sv
../rtl/rac/bd_rac_req.sv
../rtl/rac/bd_rac_check.sv
bd_rac_formal.sv
