# SIMULATOR
# The test runner builds its command from these words, so that it names no simulator itself.
SIM            ?= poppy sim
SIM_TOP_OPT    ?= --top
SIM_SEED_OPT   ?= --seed
SIM_LIST_OPT   ?= -F
SIM_DEFINE_OPT ?= +define+
# Random start state of the design under test; the runner fills in {seed} and {dut}.
SIM_RANDINIT   ?= --two-state=random:{seed} --two-state-module {dut}
# Compiled designs are kept in the folder that follows this option and reused by every run with
# the same sources and options. The simulator checks the sources' contents, not their times, and
# replaces an entry by renaming, so parallel runs may share the folder. A random start state
# is compiled afresh each run.
SIM_CACHE_OPT  ?= --cache
# A synthesized netlist runs with the cells' functional models, their timing left out.
SIM_NETLIST_OPT ?= -nospecify
# Caps the threads that compile a design in the background of its run. Without it every run
# starts one per processor, however many runs share the machine; the runner follows it with
# its share of the processors.
SIM_BUILD_THREADS_OPT ?= --build-threads
export SIM SIM_TOP_OPT SIM_SEED_OPT SIM_LIST_OPT SIM_DEFINE_OPT SIM_RANDINIT SIM_CACHE_OPT SIM_NETLIST_OPT \
	SIM_BUILD_THREADS_OPT

# ELABORATION CHECK
# Refuses latches, combinational loops, undriven and multiply driven nets. The macro port
# file is trusted and its modules stay black boxes.
SYNTH_LINT ?= gatesyn lint --rules chip --no-latches
# $(call synth_lint,TOP,LIST[,PARAMS]) where PARAMS are NAME=VALUE words of a reduced build.
synth_lint = $(SYNTH_LINT) --top $(1) $(foreach param,$(3),-G $(param)) --ours $(MACRO_PORTS) \
	--empty-blackboxes -F $(2)

# SYNTHESIS
# $(call synth_run,TOP,LIST,OUT_DIR,SDC_FILES[,PARAMS]) with the slow-corner libraries in
# SYNTH_LIBS and the top-level parameters of a reduced build as NAME=VALUE words in PARAMS.
# Anything the tool would drop, default or guess, a failed SDC command included, stops the run.
SYNTH ?= gatesyn
SYNTH_THREADS ?= $(shell nproc)
synth_run = mkdir -p $(3) && SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
	SYNTH_TIE_HIGH="$(SYNTH_TIE_HIGH)" SYNTH_TIE_LOW="$(SYNTH_TIE_LOW)" SYNTH_PORT_BUFFER="$(SYNTH_PORT_BUFFER)" \
	SYNTH_PARAMS="$(5)" SYNTH_THREADS=$(SYNTH_THREADS) $(SYNTH) --no-guess --run-record $(3)/synth.run.json \
	tools/synth.tcl $(1) $(2) $(3) $(4)

# PLACE AND ROUTE
# The stock flow scripts run with this executable in place of OpenROAD.
PNR_EXE ?= $(shell command -v laypnr)
# Detailed routing stops after PNR_ROUTE_SECONDS of wall time with its violations left, so that a
# layout that does not close still reaches the final reports. The flow takes these words in place
# of its own router options.
PNR_ROUTE_SECONDS ?= 5400
PNR_ROUTE_ARGS ?= -droute_time_limit $(PNR_ROUTE_SECONDS) -verbose 1

# EQUIVALENCE
# $(call equiv_run,TOP,LIST,NETLIST,STAGES_DIR,WORK_DIR[,PARAMS]) proves NETLIST equal to the RTL,
# with the stage folder that synthesis wrote as hints. Only a proof exits 0.
# A routed netlist also gets the empty modules of the cells that have no function.
EQUIV ?= tools/equiv.sh
equiv_run = SYNTH_LIBS="$(SYNTH_LIBS)" EQUIV_CELL_STUBS="$(EQUIV_CELL_STUBS)" $(EQUIV) $(1) $(2) $(3) $(4) $(5) $(6)

# $(call equiv_netlists,TOP,GOLDEN,CANDIDATE,WORK_DIR) proves one netlist equal to another, such as
# the routed netlist to the synthesized one. Only a proof exits 0.
EQUIV_NETLISTS ?= tools/equiv_netlists.sh
equiv_netlists = SYNTH_LIBS="$(SYNTH_LIBS)" EQUIV_CELL_STUBS="$(EQUIV_CELL_STUBS)" $(EQUIV_NETLISTS) $(1) $(2) $(3) $(4)
