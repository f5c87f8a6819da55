# ASAP7 PLATFORM
FLOW_HOME ?= /opt/orfs/flow
ASAP7_DIR  = $(FLOW_HOME)/platforms/asap7
ASAP7_LIB  = $(ASAP7_DIR)/lib/NLDM

# SLOW CORNER, RVT
ASAP7_SLOW_LIBS = \
	$(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# MEMORY MACROS
# The RAM wrappers choose among these. Their libraries are in nanoseconds, so they must follow
# the standard cells wherever the first library sets the time unit.
ASAP7_MACROS = \
	fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeram7_256x32 fakeram7_256x34 \
	fakeram7_128x64 fakeram7_64x28 fakeram7_64x25 fakeram7_64x21 \
	fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
ASAP7_MACRO_LIBS = $(foreach macro,$(ASAP7_MACROS),$(ASAP7_LIB)/$(macro).lib)
ASAP7_MACRO_LEFS = $(foreach macro,$(ASAP7_MACROS),$(ASAP7_DIR)/lef/$(macro).lef)

# CELL MODELS
# Functional models of the RVT cells, for simulation of a synthesized netlist.
ASAP7_CELL_MODELS = $(addprefix $(ASAP7_DIR)/verilog/stdcell/, \
	asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
	asap7sc7p5t_SEQ_RVT_TT_220101.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)

# Empty modules of the fill, tap and decap cells, which a routed netlist holds.
ASAP7_PHYSICAL_CELLS = $(ASAP7_DIR)/verilog/stdcell/empty.v

# CELLS
ASAP7_DONT_USE    = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
ASAP7_TIE_HIGH    = TIEHIx1_ASAP7_75t_R H
ASAP7_TIE_LOW     = TIELOx1_ASAP7_75t_R L
ASAP7_PORT_BUFFER = BUFx2_ASAP7_75t_R
