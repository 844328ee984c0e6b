ASAP7 := $(FLOW_HOME)/platforms/asap7
ASAP7_LIB := $(ASAP7)/lib/NLDM

# slow corner, RVT, as the platform's WC_NLDM_LIB_FILES
ASAP7_WC_LIBS := \
	$(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# simulation models of the RVT cells, and empty ones of taps, fillers and decaps
ASAP7_CELL_MODELS := \
	$(wildcard $(ASAP7)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
	$(ASAP7)/verilog/stdcell/empty.v

ASAP7_TECH_LEF := $(ASAP7)/lef/asap7_tech_1x_201209.lef
ASAP7_SC_LEF := $(ASAP7)/lef/asap7sc7p5t_28_R_1x_220121a.lef
ASAP7_RC := $(ASAP7)/setRC.tcl

# the platform's DONT_USE_CELLS
ASAP7_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# macros that rtl/ram instantiates; their Liberty files have one corner
MACROS := \
	fakeram7_2048x39 \
	fakeram7_256x256 \
	fakeram7_256x34 \
	fakeram7_256x32 \
	fakeram7_128x64 \
	fakeram7_64x256 \
	fakeregfile_32x46 \
	fakeregfile_64x64 \
	fakeregfile_128x64

MACRO_LIBS := $(foreach macro,$(MACROS),$(ASAP7_LIB)/$(macro).lib)
MACRO_LEFS := $(foreach macro,$(MACROS),$(ASAP7)/lef/$(macro).lef)
