`verilator_config
// the address helpers of the package each read only their own field of the line address
lint_off -rule UNUSEDSIGNAL -file "*/bd_pkg.sv"
// several package constants are used only by the testbench or one build
lint_off -rule UNUSEDPARAM -file "*/bd_pkg.sv"
// behavioural models of the PDK's memory macros stand in for black boxes
lint_off -file "*dv/models/*"
// records keep the core and the full header, and each receiver reads the fields it needs
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/bd_snp_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/bd_fab_rx_if.sv"
// the tracker takes its GrantAck early from rac_served, which the RAC already drives
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/bd_wake_if.sv" -match "*rac_served*"
// the tracker keeps its own copy of P1, and the other lookups match the address alone
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/bd_lookup_if.sv" -match "*'valid'*"
