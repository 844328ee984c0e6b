# Every macro of the bank has all its pins on one edge, on M4, between the
# macro's own M4 supply straps. The macro placer narrows halos where it sees
# no wires pass, and the pin edges of the directory regfiles were left 2 to
# 17 um from the next macro, where the router could not reach the pins. The
# placer packs the directory regfiles in the middle of the die, some with
# their pin edges facing, and with full halos of 10 um and 20 um at the left
# and right edges, where the pins are, the router left some 1,700 and 320
# faults there. The halo at those edges is 30 um. The placer then set them
# on the fence at the bottom, in the wires from the bottom pins, where the
# router left 1,529 faults, so the fence lies 60 um inside the core.
export MACRO_PLACE_HALO ?= 30 10

# fixed die, with the macros fenced 60 um inside it so that the port cells
# and the wires to the pins have a ring of their own
export CORE_UTILIZATION =
export DIE_AREA ?= 0 0 660 660
export CORE_AREA ?= 1 1 659 659
export RTLMP_ARGS ?= -halo_width 30 -halo_height 10 -use_full_halo \
	-fence_lx 60 -fence_ly 60 -fence_ux 600 -fence_uy 600 -target_util 0.6

# pins spread over the four edges
export IO_CONSTRAINTS = $(PNR_CONFIG_DIR)/pins_bd_bank.tcl
export PRE_IO_PLACEMENT_TCL = $(PNR_CONFIG_DIR)/pins_bd_bank.tcl
export PLACE_PINS_ARGS ?= -min_distance 0.36
