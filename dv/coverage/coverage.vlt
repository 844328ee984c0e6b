`verilator_config
// count only the RTL, and keep the cover points of the testbench and checkers;
// run_coverage.py fails if either pattern names a file of the design's lists
coverage_off -file "*dv/*"
coverage_off -file "*_chk.sv"

// Lines of the RTL are excluded in exclusions.csv, by label rather than by
// number, and run_coverage.py adds them to its copy of this file.
