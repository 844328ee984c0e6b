# simulator: {files} {cfiles} {seed} {top} {plusargs} {defines} are filled in by dv/run_tests.py
SIM_CMD ?= poppy sim --top {top} --seed {seed} -f {files} {defines} {cfiles} +seed={seed} {plusargs}
SIM_NAME := poppy
# every register and memory of the design starts from a random value
SIM_RANDOM_INIT := --two-state=random:{seed} --two-state-module bd_l2
# a line the simulator prints when the design does not compile
SIM_BUILD_ERROR := ^[^ :]+:[0-9]+(:[0-9]+)?: error:

# gate-level run from unknown values: $(1) sources, $(2) C files, $(3) seed, $(4) plusargs
GATE_SIM_CMD = poppy sim -nospecify --top tb --seed $(3) $(1) $(2) +seed=$(3) $(4)

# elaboration check: latches, loops, undriven and multiply driven nets, and
# array reads that can pass the end of the array
ELAB_CMD = sh tools/elab.sh gatesyn lint --rules chip --no-latches --portable --empty-blackboxes

# synthesis, driven by the SYNTH_* variables in the environment
SYNTH_TOOL = gatesyn
SYNTH_CMD = gatesyn tools/synth.tcl
SYNTH_THREADS ?= 3
SYNTH_SUMMARY = $(PYTHON) tools/synth_summary.py

# layout under OpenROAD-flow-scripts
PNR_TOOL = laypnr
# hook that gives the port clock the latency of the tree
PNR_PORT_CLOCKS = $(abspath tools/pnr_ports.tcl)
PNR_FLOW_ARGS = OPENROAD_EXE=$(shell command -v laypnr) \
	PRE_FLOORPLAN_TCL=$(PNR_PORT_CLOCKS)
PNR_THREADS ?= 3

# equivalence of a netlist with its RTL
EQ_TOOL = eqcheck
EQ_CMD = sh tools/eqcheck.sh
