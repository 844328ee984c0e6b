include tools/tools.mk

# every tool the flow names must be on PATH
check:
	@command -v $(SIM_NAME) >/dev/null
	@command -v $(SYNTH_TOOL) >/dev/null
