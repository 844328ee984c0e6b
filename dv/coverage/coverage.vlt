`verilator_config
// count only the RTL, and keep the cover points of the testbench and checkers
coverage_off -file "*dv/*"
coverage_off -file "*_chk.sv"

// exclusions, each with its reason
// bd_tracker sets evt_hit only for the eight event kinds that have arms in
// bd_trk_entry, so its default arm is defensive and cannot be reached
coverage_off -file "*rtl/trk/bd_trk_entry.sv" -lines 146
