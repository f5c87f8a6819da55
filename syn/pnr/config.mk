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
# Every macro has all its pins on one vertical edge, on M4. The wider halo at the sides keeps a
# channel of 10 um at that edge, even where the macro faces the back of another, and the rows are
# cut 6 um from the sides so that no cell stands among the pins.
export MACRO_PLACE_HALO  = 10 4
export MACRO_ROWS_HALO_X = 6
export GDS_ALLOW_EMPTY   = fake.*

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
# A core at 45% left global routing with over ten times the overflow of one at 35%, and its
# detailed route with minimum steps and shorts on M8 where the tracks ran out.
export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.50

# ROUTING LAYERS
export MIN_ROUTING_LAYER = M2
export MAX_ROUTING_LAYER = M9

# The clock trunk nets above the leaf buffers cross most of the die. On the lower layers their
# resistance put about 450 ps more into the routed tree at WC than the tree builder planned,
# which the port paths lose at both ends, so those nets are kept on M6 to M9.
export PRE_GLOBAL_ROUTE_TCL = $(BL2_ROOT)/syn/pnr/clock_layers.tcl

# HOLD CELLS
# The ports are timed against a port clock of 850 ps at both corners, while the tree reaches the
# registers at 420 to 480 ps at BC, so a registered output needs up to 380 ps of padding there.
# The platform's list bars every fractional-drive cell, and with them the hold buffers HB1xp67 to
# HB4xp67, which give two to three times the delay of a BUFx2 in a cell of like size. The list
# below is the platform's without the hold buffers. It must be an override, because the platform
# sets its own after this file.
override DONT_USE_CELLS = *x1p*_ASAP7* A*xp*_ASAP7* F*xp*_ASAP7* HA*xp*_ASAP7* I*xp*_ASAP7* \
	M*xp*_ASAP7* N*xp*_ASAP7* O*xp*_ASAP7* X*xp*_ASAP7* SDF* ICG*
export DONT_USE_CELLS

# TIMING REPAIR
# The reduced build misses the clock by about a nanosecond after global placement, so repair
# works on the worst 10% of the failing endpoints and stops without the last-gasp pass, to keep
# the run near an hour on four threads. Repair after global route is left out, because the
# detailed router has been seen to stop after it on a clock missed by far, and because on the
# netlist with buffer trees its hold repair pushed the worst setup slack at WC from -624.6 ps to
# -1,222.1 ps.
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
# A via onto an M4 pin of a regfile macro cannot clear the macro's own M4 straps, so V4 is blocked
# over the pin strip and those pins are entered on M4.
export PRE_DETAIL_ROUTE_TCL  = $(BL2_ROOT)/syn/pnr/macro_pin_vias.tcl
export POST_DETAIL_ROUTE_TCL = $(BL2_ROOT)/syn/pnr/save_route.tcl

# REPORTS
export POST_FINAL_REPORT_TCL = $(BL2_ROOT)/syn/pnr/signoff.tcl
