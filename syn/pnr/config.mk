include $(BL2_ROOT)/syn/asap7.mk

# DESIGN
export PLATFORM        = asap7
export DESIGN_NAME    ?= bl2_mp_top
export DESIGN_NICKNAME = bl2_pnr
export VERILOG_FILES   = $(SYNTH_NETLIST_FILES)
export SDC_FILE        = $(BL2_ROOT)/syn/bl2.sdc

# MEMORY MACROS
export ADDITIONAL_LEFS  = $(ASAP7_MACRO_LEFS)
export ADDITIONAL_LIBS  = $(ASAP7_MACRO_LIBS)
# The halo leaves a channel of 4 um around every macro for the wires to its pins.
export MACRO_PLACE_HALO = 4 4
export GDS_ALLOW_EMPTY  = fake.*

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
# At 40% of the core and a density of 0.60, global routing left 2.8% of the die over capacity
# on M2 to M7. The core is larger, the cells are spread thinner and M8 and M9 carry signals.
export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.50

# ROUTING LAYERS
export MIN_ROUTING_LAYER = M2
export MAX_ROUTING_LAYER = M9

# TIMING REPAIR
# The reduced build misses the clock by about a nanosecond after global placement, so repair
# works on the worst 10% of the failing endpoints and stops without the last-gasp pass, to keep
# the run near an hour on four threads. Repair after global route is left out, because the
# detailed router has been seen to stop after it on a clock missed by far.
export TNS_END_PERCENT         = 10
export SKIP_LAST_GASP          = 1
export SKIP_INCREMENTAL_REPAIR = 1

# RESET BEFORE PLACEMENT
# The synchronized reset is one unbuffered net until the resizer runs after global placement.
# The stages up to then check data pins only, so that floorplan repair and timing-driven
# placement do not chase recovery and removal on that net. Other stages between them do not time.
export PRE_FLOORPLAN_TCL    = $(BL2_ROOT)/syn/pnr/data_pins_only.tcl
export PRE_GLOBAL_PLACE_TCL = $(BL2_ROOT)/syn/pnr/data_pins_only.tcl

# ROUTING
export POST_DETAIL_ROUTE_TCL = $(BL2_ROOT)/syn/pnr/save_route.tcl

# REPORTS
export POST_FINAL_REPORT_TCL = $(BL2_ROOT)/syn/pnr/signoff.tcl
