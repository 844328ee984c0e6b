include tools/tools.mk

VERILATOR ?= verilator
SLANG ?= slang
PYTHON ?= python3
JOBS ?= $(shell nproc)
ONLY ?=
BUILD := build

RTL_FULL := rtl/bd_l2.f
RTL_REDUCED := rtl/bd_l2_reduced.f
LINT_WAIVERS := rtl/lint_waivers.vlt

.PHONY: all ci lint lint-full lint-reduced test elab elab-full elab-reduced model mutants synth clean

all: lint test elab

ci: lint test elab mutants

lint: lint-full lint-reduced

lint-full:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f $(RTL_FULL) -f dv/models/models.f --top-module bd_l2
	$(SLANG) -q -f $(RTL_FULL) -f dv/models/models.f --top bd_l2

lint-reduced:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -DBD_REDUCED -f $(RTL_REDUCED) -f dv/models/models.f --top-module bd_l2
	$(SLANG) -q -f $(RTL_REDUCED) -f dv/models/models.f --top bd_l2

test:
	SIM_CMD='$(SIM_CMD)' SIM_RANDOM_INIT='$(SIM_RANDOM_INIT)' SIM_BUILD_ERROR='$(SIM_BUILD_ERROR)' \
		$(PYTHON) dv/run_tests.py --jobs $(JOBS) --logs $(BUILD)/test $(if $(ONLY),--only $(ONLY))

elab: elab-full elab-reduced

elab-full:
	$(ELAB_CMD) --top bd_l2 --ours dv/models/models_blackbox.sv -f $(RTL_FULL)

elab-reduced:
	$(ELAB_CMD) --top bd_l2 --ours dv/models/models_blackbox.sv -f $(RTL_REDUCED)

model:
	$(MAKE) -C model BUILD=$(abspath $(BUILD))/model

mutants:
	SIM_CMD='$(SIM_CMD)' SIM_BUILD_ERROR='$(SIM_BUILD_ERROR)' $(PYTHON) dv/mutants/run_mutants.py --ci

clean:
	rm -rf $(BUILD)

# synthesis and layout
include syn/asap7.mk

SYN_BUILD := $(BUILD)/syn
PNR_BUILD := $(BUILD)/pnr
SYN_SDC := syn/bd_l2.sdc
SYN_PATHS ?= 20
UNIT ?= bd_bank

# units synthesized, laid out and checked one by one
UNITS := bd_wbb bd_regs bd_reset_ctl bd_fab_in bd_core_ingress bd_fab_out bd_snp_data \
	bd_core_egress bd_rac bd_fwd bd_tracker bd_bank
SYN_UNITS ?= $(UNITS)
PNR_UNITS ?= $(UNITS)
EQ_UNITS ?= $(UNITS)
# 0 checks the netlist of an earlier synthesis, such as that of a layout
EQ_SYNTH ?= 1

# parameters of a unit as bd_l2 sets them, where they differ from the
# defaults (NUM_ERR_SRC is ERR_BANK0 + NUM_BANKS there)
PARAMS_bd_regs := NUM_ERR_SRC=14

# Units whose layout takes the port budgets of the constraints on both sides
# of every port, so no path may run from an input port to an output port.
# Their synthesis fails on such a path, and the others only report it.
NO_THROUGH_PATHS := bd_tracker bd_snp_data

# $(1) top, $(2) file list, $(3) folder, $(4) "any" to pass a missed clock or
# a forbidden path from input to output, or "parts" to pass any summary,
# $(5) modules kept whole, $(6) modules left as black boxes
synthesize = @echo "synthesis of $(1) from $(2) in $(3)"; mkdir -p $(3) && \
	SYNTH_TOP=$(1) SYNTH_FILES=$(2) SYNTH_OUT=$(3) SYNTH_SDC=$(SYN_SDC) \
	SYNTH_PARAMS='$(PARAMS_$(1))' SYNTH_KEEP='$(5)' SYNTH_BLACKBOX='$(6)' \
	SYNTH_LIBS='$(ASAP7_WC_LIBS)' SYNTH_MACRO_LIBS='$(MACRO_LIBS)' \
	SYNTH_LEFS='$(ASAP7_TECH_LEF) $(ASAP7_SC_LEF) $(MACRO_LEFS)' \
	SYNTH_RC_FILE=$(ASAP7_RC) SYNTH_DONT_USE='$(ASAP7_DONT_USE)' \
	SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_PATHS=$(SYN_PATHS) \
	$(SYNTH_CMD) > $(3)/synth.log 2>&1 || { tail -n 20 $(3)/synth.log; exit 1; }; \
	$(SYNTH_SUMMARY) $(3) --log $(3)/synth.log \
		$(if $(filter $(1),$(NO_THROUGH_PATHS)),--no-through-paths) > $(3)/summary.txt; \
	status=$$?; cat $(3)/summary.txt; \
	if [ $$status -ge 2 ] && [ "$(4)" = any ]; then status=0; fi; \
	if [ "$(4)" = parts ]; then status=0; fi; exit $$status

.PHONY: synth synth-full synth-reduced synth-unit synth-units pnr

synth: synth-full synth-reduced

synth-full:
	$(call synthesize,bd_l2,$(RTL_FULL),$(SYN_BUILD)/full)

synth-reduced:
	$(call synthesize,bd_l2,$(RTL_REDUCED),$(SYN_BUILD)/reduced)

synth-unit: synth-unit-$(UNIT)

synth-units: $(addprefix synth-unit-,$(SYN_UNITS))

synth-unit-%:
	$(call synthesize,$*,$(RTL_FULL),$(SYN_BUILD)/$*)

# layout of each unit in PNR_UNITS from its own synthesis
layout = $(MAKE) -C $(PNR_BUILD)/$(1) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/pnr/config.mk) \
	PNR_TOP=$(1) PNR_NETLIST=$(abspath $(SYN_BUILD)/$(1)/$(1).v) \
	NUM_CORES=$(PNR_THREADS) $(PNR_FLOW_ARGS)

pnr: $(addprefix pnr-,$(PNR_UNITS))

pnr-%:
	$(call synthesize,$*,$(RTL_FULL),$(SYN_BUILD)/$*)
	rm -rf $(PNR_BUILD)/$* && mkdir -p $(PNR_BUILD)/$*
	git rev-parse HEAD > $(PNR_BUILD)/$*/commit.txt
	$(call layout,$*) > $(PNR_BUILD)/$*/flow.log 2>&1 || \
		{ tail -n 30 $(PNR_BUILD)/$*/flow.log; exit 1; }
	$(MAKE) signoff-$*

# sign-off report of a finished layout
signoff-%:
	$(call layout,$*) run RUN_SCRIPT=$(abspath syn/pnr/report.tcl) RUN_LOG_NAME_STEM=signoff \
		> $(PNR_BUILD)/$*/signoff.log 2>&1; \
	status=$$?; sed -n '/^corner /,$$p' $(PNR_BUILD)/$*/signoff.log | grep -v '^\[WARNING'; \
	exit $$status

# timing of the assembled block, outside CI like the layouts
# The top's own glue is synthesized with every unit as a black box, and each
# unit comes from its routed netlist and parasitics. bd_bank stands for all four
# banks, so the block has 15 unit instances. ASSEMBLED_SIGNOFF=0 is an estimate
# with an ideal clock, which takes a unit's synthesis where it has no layout.
GLUE_BUILD := $(SYN_BUILD)/glue
ASSEMBLED_SIGNOFF ?= 1
ASSEMBLED_INSTANCES := 15
# worst ends between units that the pairs of units are read from
ASSEMBLED_PATHS ?= 2000
routed_parasitics = $(PNR_BUILD)/$(1)/results/asap7/$(1)/base/6_final.spef
routed = $(or $(filter 1,$(ASSEMBLED_SIGNOFF)),$(and $(wildcard $(call routed_netlist,$(1))),$(wildcard $(call routed_parasitics,$(1)))))
assembled_netlist = $(abspath $(if $(call routed,$(1)),$(call routed_netlist,$(1)),$(SYN_BUILD)/$(1)/$(1).v))
assembled_parasitics = $(1) $(if $(call routed,$(1)),$(abspath $(call routed_parasitics,$(1))),-)
assembled_files = $(foreach unit,$(UNITS),$(call assembled_netlist,$(unit)) \
	$(filter-out -,$(lastword $(call assembled_parasitics,$(unit)))))
assembled_missing = $(filter-out $(wildcard $(assembled_files)),$(assembled_files))

.PHONY: synth-glue timing-assembled

# The timer's netlist reader takes no parameters on instances, so they are
# dropped from the glue. BANK sets only the constant bank bits of the bank's
# P2 addresses. The glue has no register, and its summary is not checked.
synth-glue:
	$(call synthesize,bd_l2,$(RTL_FULL),$(GLUE_BUILD),parts,,$(UNITS))
	sed -E 's/^(\s+[A-Za-z_][A-Za-z0-9_]*) #\(.*\) (\S+\s+\()$$/\1 \2/' $(GLUE_BUILD)/bd_l2.v > $(GLUE_BUILD)/glue.v
	@! grep -n ' #(' $(GLUE_BUILD)/glue.v

timing-assembled: synth-glue
	$(if $(assembled_missing),@echo "assembled timing failed: no $(assembled_missing)"; exit 1)
	mkdir -p $(PNR_BUILD)/bd_l2
	$(call layout,bd_l2) run RUN_SCRIPT=$(abspath syn/pnr/assembled.tcl) RUN_LOG_NAME_STEM=assembled \
		ASSEMBLED_SIGNOFF=$(ASSEMBLED_SIGNOFF) ASSEMBLED_OUT=$(abspath $(PNR_BUILD)/bd_l2/assembled) \
		ASSEMBLED_TOP_NETLIST=$(abspath $(GLUE_BUILD)/glue.v) ASSEMBLED_INSTANCES=$(ASSEMBLED_INSTANCES) \
		ASSEMBLED_PATHS=$(ASSEMBLED_PATHS) \
		ASSEMBLED_NETLISTS='$(foreach unit,$(UNITS),$(call assembled_netlist,$(unit)))' \
		ASSEMBLED_PARASITICS='$(foreach unit,$(UNITS),$(call assembled_parasitics,$(unit)))' \
		ASSEMBLED_PORT_CLOCKS=$(PNR_PORT_CLOCKS) \
		> $(PNR_BUILD)/bd_l2/assembled.log 2>&1; \
	status=$$?; sed -n '/^units /,$$p' $(PNR_BUILD)/bd_l2/assembled.log | grep -v '^\[WARNING'; \
	[ $$status -eq 0 ] || tail -n 20 $(PNR_BUILD)/bd_l2/assembled.log; \
	exit $$status

# equivalence of each unit's synthesized and routed netlists with its RTL
EQ_BUILD := $(BUILD)/eq
routed_netlist = $(PNR_BUILD)/$(1)/results/asap7/$(1)/base/6_final.v
# $(1) unit, $(2) netlist, $(3) folder, $(4) synthesis stages if not the unit's own
equivalence = EQ_FILES=$(RTL_FULL) EQ_PARAMS='$(PARAMS_$(1))' EQ_LIBS='$(ASAP7_WC_LIBS)' \
	EQ_MACRO_LIBS='$(MACRO_LIBS)' EQ_THREADS=$(SYNTH_THREADS) \
	$(EQ_CMD) $(1) $(2) $(or $(4),$(SYN_BUILD)/$(1)/stages) $(3)

# A unit too large to check whole is checked in parts. Its synthesis keeps
# the modules listed here, each is checked against its own RTL, and the rest
# against the RTL with these modules as black boxes. The same synthesis gives
# the cells of each part. Its summary cannot read the reports of the kept
# modules and is not checked.
PARTS_bd_tracker := bd_trk_entry bd_trk_release bd_trk_snoop bd_trk_srsp \
	bd_trk_pass bd_trk_age bd_trk_lookup
synthesize_parts = $(call synthesize,$(1),$(RTL_FULL),$(SYN_BUILD)/$(1)_parts,parts,$(PARTS_$(1)))

.PHONY: equiv equiv-routed

synth-parts-%:
	$(call synthesize_parts,$*)

equiv: $(addprefix equiv-synth-,$(EQ_UNITS))

equiv-routed: $(addprefix equiv-routed-,$(EQ_UNITS))

equiv-synth-%:
	$(if $(filter 1,$(EQ_SYNTH)),$(call synthesize,$*,$(RTL_FULL),$(SYN_BUILD)/$*,any))
	$(call equivalence,$*,$(SYN_BUILD)/$*/$*.v,$(EQ_BUILD)/$*/synth)

equiv-parts-%:
	$(if $(filter 1,$(EQ_SYNTH)),$(call synthesize_parts,$*))
	EQ_PARTS='$(PARTS_$*)' $(call equivalence,$*,$(SYN_BUILD)/$*_parts/$*.v,$(EQ_BUILD)/$*/parts,$(SYN_BUILD)/$*_parts/stages)

# the routed netlist is compared against the synthesis that the layout used
equiv-routed-%:
	$(call equivalence,$*,$(call routed_netlist,$*),$(EQ_BUILD)/$*/routed)

# gate-level runs of the synthesized full build, outside CI
GATE_BUILD := $(BUILD)/gate
GATE_NETLIST := $(SYN_BUILD)/full/bd_l2.v
GATE_TEST ?= wb_l1_victim
GATE_SEED ?= 1
GATE_RESETS := power cache apb

# $(1) log, the rest for the simulator; passes on exit 0 with a PASS line and no FAIL
gate_run = $(call GATE_SIM_CMD,$(2),$(3),$(GATE_SEED),$(4)) > $(1) 2>&1; status=$$?; \
	if [ $$status -eq 0 ] && grep -q PASS $(1) && ! grep -q FAIL $(1); then \
		echo "PASS  $(notdir $(1))"; else echo "FAIL  $(notdir $(1))"; tail -n 20 $(1); exit 1; fi

.PHONY: gate-netlist gate-test gate-reset

gate-netlist:
	@test -f $(GATE_NETLIST) || { echo "$(GATE_NETLIST) is missing: run make synth-full"; exit 1; }
	@mkdir -p $(GATE_BUILD)
	@{ echo -Irtl; echo rtl/bd_pkg.sv; echo $(GATE_NETLIST); \
		for cell in $(ASAP7_CELL_MODELS); do echo $$cell; done; } > $(GATE_BUILD)/netlist.f

# the testbench of the top-level tests, without the checkers bound into the RTL
gate-test: gate-netlist
	@grep -v -e '^-f rtl/' -e '^-f dv/bind/' dv/tb/files.f > $(GATE_BUILD)/tb.f
	@$(call gate_run,$(GATE_BUILD)/$(GATE_TEST).log,-f $(GATE_BUILD)/netlist.f -f $(GATE_BUILD)/tb.f,\
		dv/tlm/bd_tlm.c,+test=$(GATE_TEST))

gate-reset: gate-netlist
	@for reset in $(GATE_RESETS); do \
		$(call gate_run,$(GATE_BUILD)/reset_$$reset.log,-f $(GATE_BUILD)/netlist.f -f dv/models/models.f \
			dv/gate/reset_tb.sv,,+reset=$$reset) || exit 1; \
	done

# line and branch coverage of the RTL under Verilator, and the cover points
COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_JOBS ?= 2
COVERAGE_MIN := 90
VERILATOR_COVERAGE ?= verilator_coverage

.PHONY: coverage

coverage:
	@status=0; \
	$(PYTHON) dv/coverage/run_coverage.py --jobs $(COVERAGE_JOBS) --out $(COVERAGE_BUILD) \
		--verilator $(VERILATOR) --verilator-coverage $(VERILATOR_COVERAGE) \
		$(if $(ONLY),--only $(ONLY)) || status=1; \
	VERILATOR_COVERAGE=$(VERILATOR_COVERAGE) dv/coverage/report.sh $(COVERAGE_BUILD) $(COVERAGE_MIN) \
		|| status=1; \
	exit $$status

# formal proofs: every task of every formal/*.sby, each in its own folder,
# FORMAL_JOBS at a time
FORMAL_BUILD := $(BUILD)/formal
FORMAL_TIMEOUT ?= 900
FORMAL_JOBS ?= $(JOBS)

.PHONY: formal

formal:
	@rm -rf $(FORMAL_BUILD) && mkdir -p $(FORMAL_BUILD); \
	for job in formal/*.sby; do \
		name=$$(basename $$job .sby); \
		for task in $$(sby --dumptasks $$job) ; do echo "$$name $$task"; done; \
	done > $(FORMAL_BUILD)/tasks.txt; \
	test -s $(FORMAL_BUILD)/tasks.txt || { echo "no formal tasks"; exit 1; }; \
	xargs -P $(FORMAL_JOBS) -L 1 formal/run_task.sh $(abspath $(FORMAL_BUILD)) $(FORMAL_TIMEOUT) \
		< $(FORMAL_BUILD)/tasks.txt | tee $(FORMAL_BUILD)/results.txt; \
	passed=$$(grep -c '^PASS ' $(FORMAL_BUILD)/results.txt); \
	failed=$$(( $$(wc -l < $(FORMAL_BUILD)/tasks.txt) - passed )); \
	echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]
