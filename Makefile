SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

include tools/tools.mk
include syn/asap7.mk

BUILD_DIR ?= build
PYTHON    ?= python3
VERILATOR ?= verilator
SLANG     ?= slang

# SHIPPED BUILDS
BUILDS   ?= mp up
TOP_mp   ?= bl2_mp_top
LIST_mp  ?= rtl/bl2_mp.f
TOP_up   ?= bl2_up_top
LIST_up  ?= rtl/bl2_up.f

# REDUCED BUILDS
# The layout and formal builds are the MP top with smaller parameters, given as NAME=VALUE.
TOP_pnr       ?= $(TOP_mp)
LIST_pnr      ?= $(LIST_mp)
PARAMS_pnr    ?= CORES=4 SLICES=2 SETS=128 LINKS=1
TOP_formal    ?= $(TOP_mp)
LIST_formal   ?= $(LIST_mp)
PARAMS_formal ?= CORES=2 SLICES=1 SETS=1 WAYS=2 LINKS=1 LFC_TRK=2 IO_TRK=1 CO_TRK=3 SNP_TRK=2 PWB_LINES=2

# SHARED INPUTS
CHECKERS      = rtl/bl2_chk.f
LINT_WAIVERS  = rtl/bl2_lint.vlt
CHECK_WAIVERS = rtl/bl2_lint_chk.vlt
SLANG_OPTIONS = rtl/bl2_slang.f
MACRO_PORTS   = syn/asap7_macro_ports.v
SDC           = syn/bl2.sdc
SDC_SYNTH     = syn/bl2.sdc syn/bl2_synth.sdc
PNR_CONFIG    = syn/pnr/config.mk

SYNTH_LIBS     = $(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)
SYNTH_DONT_USE    = $(ASAP7_DONT_USE)
SYNTH_TIE_HIGH    = $(ASAP7_TIE_HIGH)
SYNTH_TIE_LOW     = $(ASAP7_TIE_LOW)
SYNTH_PORT_BUFFER = $(ASAP7_PORT_BUFFER)

.PHONY: all lint test test-long elab model mutants mutants-ci coverage formal formal-long synth synth-mp synth-up synth-unit pnr clean

all: lint test elab

# LINT
# Each build is read twice: as simulated, with the bound checkers, and as synthesized, with the
# memory macros in place of the behavioural RAM models.
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	@echo "== lint $(TOP_$*) simulation view"
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) $(CHECK_WAIVERS) -F $(LIST_$*) -F $(CHECKERS) --top-module $(TOP_$*) $(addprefix -G,$(PARAMS_$*))
	$(SLANG) --quiet -f $(SLANG_OPTIONS) -F $(LIST_$*) -F $(CHECKERS) --top $(TOP_$*) $(addprefix -G,$(PARAMS_$*))
	@echo "== lint $(TOP_$*) synthesis view"
	$(VERILATOR) --lint-only -Wall -DSYNTHESIS $(LINT_WAIVERS) $(MACRO_PORTS) -F $(LIST_$*) --top-module $(TOP_$*) $(addprefix -G,$(PARAMS_$*))
	$(SLANG) --quiet -f $(SLANG_OPTIONS) -DSYNTHESIS $(MACRO_PORTS) -F $(LIST_$*) --top $(TOP_$*) $(addprefix -G,$(PARAMS_$*))
	@echo "== lint $(TOP_$*) passed"

# TESTS
# TEST_ARGS picks a subset while working, for example TEST_ARGS="--only smoke,xi --jobs 2".
TEST_ARGS ?=

test:
	$(PYTHON) dv/run_tests.py $(TEST_ARGS)

# Longer random seeds, outside CI.
test-long:
	$(PYTHON) dv/run_tests.py --tests dv/tests/tests_long.txt $(TEST_ARGS)

# MUTANTS
# Deliberate test bugs from dv/mutants/mutants.tsv, each applied to a copy of the repository.
# Every copy compiles once, so the simulator keeps no build for reuse.
mutants mutants-ci: export SIM_CACHE_OPT =

mutants:
	$(PYTHON) dv/mutants/run.py $(MUTANT_ARGS)

# Every row of the table runs in CI, one job per processor.
MUTANT_CI_JOBS ?= $(shell nproc)

mutants-ci:
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_CI_JOBS) --work $(BUILD_DIR)/mutants-ci

# COVERAGE
# Line and branch coverage in Verilator of the unit benches and the MP tests, outside CI. Runs at
# once follow nproc, one build at a time with up to three compile jobs. The summary per unit is
# written to $(BUILD_DIR)/coverage/summary.txt.
coverage:
	$(PYTHON) dv/coverage/run.py --work $(BUILD_DIR)/coverage $(COVERAGE_ARGS)

# FORMAL
# The coherence harness in dv/formal has the parameters of PARAMS_formal as its defaults. Each
# task has its own depth and time limit in bl2_formal.sby, and a task that fails, times out or is
# undecided fails the target. The tasks run side by side, one solver per processor. formal runs
# the tasks that fit in CI, and formal-long, outside CI, those that take up to two hours.
FORMAL_TASKS      ?= link_reach link_order opening
FORMAL_LONG_TASKS ?= link_prove reach remote_reach remote_safety
FORMAL_JOBS       ?= $(shell nproc)

formal formal-long: formal%:
	rm -rf $(BUILD_DIR)/formal$*
	mkdir -p $(BUILD_DIR)/formal$*
	cd dv/formal && sby -f -j $(FORMAL_JOBS) --prefix $(abspath $(BUILD_DIR))/formal$*/bl2 bl2_formal.sby \
		$(if $*,$(FORMAL_LONG_TASKS),$(FORMAL_TASKS))

# ELABORATION
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@echo "== elab $(TOP_$*)"
	$(call synth_lint,$(TOP_$*),$(LIST_$*),$(PARAMS_$*))
	@echo "== elab $(TOP_$*) passed"

# PROTOCOL MODELS
model:
	$(MAKE) -C model

# FULL-SIZE SYNTHESIS
# Both shipped builds, MP first. A miss in the MP build still lets the UP build run, and the
# target fails at the end if either missed. synth-mp and synth-up run one build alone.
synth:
	status=0; \
	$(MAKE) synth-mp || status=1; \
	$(MAKE) synth-up || status=1; \
	exit $$status

synth-mp:
	mkdir -p $(BUILD_DIR)
	$(call synth_run,$(TOP_mp),$(LIST_mp),$(BUILD_DIR)/synth,$(SDC_SYNTH)) 2>&1 | tee $(BUILD_DIR)/synth.log

synth-up:
	mkdir -p $(BUILD_DIR)
	$(call synth_run,$(TOP_up),$(LIST_up),$(BUILD_DIR)/synth_up,$(SDC_SYNTH)) 2>&1 | tee $(BUILD_DIR)/synth_up.log

# ONE UNIT
# A unit synthesized alone at the full-size clock, for example make synth-unit UNIT=link, which
# takes bl2_link from rtl/link/bl2_link.f. Its ports are timed like the block's own.
UNIT ?= link
synth-unit:
	mkdir -p $(BUILD_DIR)
	$(call synth_run,bl2_$(UNIT),rtl/$(UNIT)/bl2_$(UNIT).f,$(BUILD_DIR)/synth_$(UNIT),$(SDC_SYNTH)) 2>&1 \
		| tee $(BUILD_DIR)/synth_$(UNIT).log

# REDUCED LAYOUT
# Synthesis writes the netlist and constraints into the flow's results folder, in place of the
# flow's own synthesis step. Make is told with -o that both are current, because otherwise each
# call to the flow redoes every stage. The flow gets an empty MAKEFLAGS so that variables given
# to this make do not leak into it. pnr-flow alone reruns the layout on the last netlist, and
# pnr-route reruns detailed routing and the final report on the last global route.
PNR_DIR     = $(abspath $(BUILD_DIR)/pnr)
PNR_RESULTS = $(PNR_DIR)/results/asap7/bl2_pnr/base
PNR_CORES  ?= 4
PNR_FLOW    = MAKEFLAGS= $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
	WORK_HOME=$(PNR_DIR) BL2_ROOT=$(CURDIR) DESIGN_NAME=$(TOP_pnr) \
	SYNTH_NETLIST_FILES=$(PNR_RESULTS)/1_2_yosys.v OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
	DETAILED_ROUTE_ARGS="$(PNR_ROUTE_ARGS)" -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

# The flow's own steps after detailed routing, run without checking the saved stages before them.
PNR_FINISH_STEPS = do-5_3_fillcell do-5_route do-5_route.sdc do-finish

.PHONY: pnr-synth pnr-equiv-synth pnr-netlist-test pnr-flow pnr-route pnr-report pnr-equiv

# A setup miss in synthesis, a failed netlist test or a layout that does not close still goes on
# through the report and the equivalence check, so that every figure is measured, and fails make
# pnr at the end.
pnr:
	status=0; $(MAKE) pnr-synth || status=$$?; \
	$(MAKE) pnr-equiv-synth || status=1; \
	$(MAKE) pnr-netlist-test || status=1; \
	$(MAKE) pnr-flow || status=1; \
	$(MAKE) pnr-report || status=1; \
	$(MAKE) pnr-equiv || status=1; exit $$status

pnr-synth: SYNTH_THREADS = $(PNR_CORES)
pnr-synth:
	mkdir -p $(PNR_DIR) $(PNR_RESULTS)
	rm -f $(PNR_DIR)/synth/$(TOP_pnr).v $(PNR_RESULTS)/1_2_yosys.v
	status=0; $(call synth_run,$(TOP_pnr),$(LIST_pnr),$(PNR_DIR)/synth,$(SDC_SYNTH),$(PARAMS_pnr)) 2>&1 \
		| tee $(PNR_DIR)/synth.log || status=$$?; \
	if [ -f $(PNR_DIR)/synth/$(TOP_pnr).v ]; then \
		cp $(PNR_DIR)/synth/$(TOP_pnr).v $(PNR_RESULTS)/1_2_yosys.v; \
		cp $(SDC) $(PNR_RESULTS)/1_2_yosys.sdc; \
	fi; exit $$status

# The testbench runs the synthesized netlist of the layout build from unknown values, with the
# cell models and behavioural models of the memory macros.
PNR_NETLIST = $(PNR_DIR)/synth/$(TOP_pnr).v
NETLIST_TIMEOUT ?= 14400
pnr-netlist-test: export NETLIST_FILES = $(ASAP7_CELL_MODELS) dv/unit/common/asap7_macro_models.sv $(PNR_NETLIST)
pnr-netlist-test:
	$(PYTHON) dv/run_tests.py --tests dv/tests/tests_netlist.txt --work $(BUILD_DIR)/netlist \
		--timeout $(NETLIST_TIMEOUT) --jobs 1

# A route that leaves a net open fails the routing step, but its design is saved and still goes
# through the final report, so that its figures are measured. The target fails all the same.
pnr-flow:
	mkdir -p $(PNR_DIR)
	touch $(PNR_DIR)/flow.start
	status=0; $(PNR_FLOW) 2>&1 | tee $(PNR_DIR)/flow.log || status=1; \
	if [ $$status -ne 0 ] && [ $(PNR_RESULTS)/5_2_route.odb -nt $(PNR_DIR)/flow.start ]; then \
		$(PNR_FLOW) $(PNR_FINISH_STEPS) 2>&1 | tee -a $(PNR_DIR)/flow.log || true; \
	fi; exit $$status

pnr-route:
	status=0; $(PNR_FLOW) do-5_2_route 2>&1 | tee $(PNR_DIR)/route.log || status=1; \
	if [ -f $(PNR_RESULTS)/5_2_route.odb ]; then \
		$(PNR_FLOW) $(PNR_FINISH_STEPS) 2>&1 | tee -a $(PNR_DIR)/route.log || status=1; \
	fi; exit $$status

pnr-report:
	$(PYTHON) syn/pnr/check_metrics.py $(PNR_DIR)

# The routed netlist is proved equal to the RTL in two steps: the layout's input netlist against
# the RTL of the reduced build, with the synthesis stages as hints, and the routed netlist against
# that input. The first step needs the most memory and runs before the layout, and only the second
# is repeated for a new layout of the same netlist. The first step records the checksum of the
# netlist it proved, and the second fails unless the layout's input still has it. Anything but a
# proof fails, a missing netlist included.
EQUIV_SYNTH_PROVED = $(PNR_DIR)/equiv_synth.proved

pnr-equiv-synth:
	test -f $(PNR_RESULTS)/1_2_yosys.v
	rm -rf $(PNR_DIR)/equiv_synth $(EQUIV_SYNTH_PROVED)
	$(call equiv_run,$(TOP_pnr),$(LIST_pnr),$(PNR_RESULTS)/1_2_yosys.v,$(PNR_DIR)/synth/stages,$(PNR_DIR)/equiv_synth,$(PARAMS_pnr)) \
		2>&1 | tee $(PNR_DIR)/equiv_synth.log
	sha256sum $(PNR_RESULTS)/1_2_yosys.v > $(EQUIV_SYNTH_PROVED)

pnr-equiv: EQUIV_CELL_STUBS = $(ASAP7_PHYSICAL_CELLS)
pnr-equiv:
	sha256sum --check --strict $(EQUIV_SYNTH_PROVED)
	test -f $(PNR_RESULTS)/6_final.v
	rm -rf $(PNR_DIR)/equiv
	$(call equiv_netlists,$(TOP_pnr),$(PNR_RESULTS)/1_2_yosys.v,$(PNR_RESULTS)/6_final.v,$(PNR_DIR)/equiv) \
		2>&1 | tee $(PNR_DIR)/equiv.log

clean:
	rm -rf $(BUILD_DIR)
