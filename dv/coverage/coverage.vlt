`verilator_config
// count only the RTL, and keep the cover points of the testbench and checkers
coverage_off -file "*dv/*"
coverage_off -file "*_chk.sv"
