# Eufaula-CT build: lint, test, elab, formal and model.

include tools/tools.mk

BUILD ?= build
RTL_F := rtl/euf_top.f
INC := +incdir+rtl/include
SEED ?= 1

.PHONY: all lint test regress test-runs sim-builds test-times test-order fcov elab formal formal-mutants model mutants synth synth-unit pnr-synth pnr gates gates-equiv gates-equiv-synth gates-equiv-routed gates-sim coverage coverage-report clean tools-check tool-versions
all: lint test elab

tool-versions:
	@$(TOOL_VERSIONS)

tools-check:
	@for c in $(TOOL_COMMANDS); do command -v $$c >/dev/null || { echo "missing tool: $$c"; exit 1; }; done

# LINT
LINT_BUILDS := 4x4 2x2
LINT_PARAMS_4x4 := -GMESH_X=4 -GMESH_Y=4
LINT_PARAMS_2x2 := -GMESH_X=2 -GMESH_Y=2 -GSTG_BYTES=8192
VERILATOR_WAIVERS := -Wno-DECLFILENAME

lint: $(LINT_BUILDS:%=$(BUILD)/lint/%.ok)

$(BUILD)/lint/%.ok: FORCE
	@mkdir -p $(@D)
	verilator --lint-only -Wall $(VERILATOR_WAIVERS) -Irtl/include -f $(RTL_F) --top-module euf_top $(LINT_PARAMS_$*)
	slang --quiet -Irtl/include -f $(RTL_F) --top euf_top $(subst -G,-G ,$(LINT_PARAMS_$*))
	@touch $@

# ELABORATION
elab:
	@mkdir -p $(BUILD)/elab
	$(ELAB) --top euf_top -f $(RTL_F)

# TESTS
# Each entry names a bench file list, its top and its options. A test passes only when the
# simulator exits 0 and the bench printed its closing "N passed, 0 failed" line.
include dv/tests/suite.mk

# TIERS
# make test runs the CI tier, every test of the suite but those of REGRESS_ONLY, and make regress
# runs the whole suite (TIER=regress). TIER=regress also gives test-times, test-order and fcov the
# tests of make regress. Tests named on the command line (make test TESTS=...) all run.
TIER ?= test
ifeq ($(origin TESTS),command line)
RUN_TESTS := $(TESTS)
else ifeq ($(TIER),regress)
RUN_TESTS := $(TESTS)
else
RUN_TESTS := $(filter-out $(REGRESS_ONLY),$(TESTS))
endif

# BENCH BUILDS
# The build options of an entry (parameters, macros, random start state) are split from its
# plusargs, and the bench file list, the top and those options name its build. Each build is made
# once into the simulator's cache, and every test of that build starts from it with the full
# options of its entry. A build made by its own run (SIM_UNCACHED) has no build step.
SIM_CACHE_DIR := $(BUILD)/sim/cache
empty :=
space := $(empty) $(empty)
sim_joined = $(strip $(subst @@$(space),@@,$(foreach w,$(1),$(w)$(if $(filter $(w),$(SIM_BUILD_PAIRED)),@@))))
sim_build_options = $(subst @@, ,$(filter $(SIM_BUILD_OPTIONS),$(call sim_joined,$(1))))
sim_build_name = $(subst /,_,$(subst =,_,$(subst +,_,$(subst :,_,$(subst @@,_,$(subst .f,,$(strip \
  $(1) $(2) $(filter $(SIM_BUILD_OPTIONS),$(call sim_joined,$(3))))))))))
define sim_build_of
SIM_BUILD_OF_$(1) := $(subst $(space),-,$(call sim_build_name,$(BENCH_$(1)),$(TOP_$(1)),$(ARGS_$(1))))
SIM_BUILD_ARGS_$$(SIM_BUILD_OF_$(1)) := $(addprefix -f ,$(BENCH_$(1))) --top $(TOP_$(1)) \
  $(call sim_build_options,$(ARGS_$(1)))
SIM_CACHED_$(1) := $(if $(filter $(SIM_UNCACHED),$(ARGS_$(1))),,yes)
endef
$(foreach t,$(TESTS),$(eval $(call sim_build_of,$(t))))
SIM_BUILDS := $(sort $(foreach t,$(TESTS),$(if $(SIM_CACHED_$(t)),$(SIM_BUILD_OF_$(t)))))

sim-builds: $(SIM_BUILDS:%=$(BUILD)/sim/%.built)

$(BUILD)/sim/%.built: FORCE
	@mkdir -p $(@D) $(SIM_CACHE_DIR)
	@echo "build $*"
	@$(TIMED) $(BUILD)/sim/$*.time $(call SIM_BUILD,$(SIM_CACHE_DIR),$(SIM_BUILD_ARGS_$*),$(BUILD)/sim/$*.status) \
	  > $(BUILD)/sim/$*.log 2>&1; $(call SIM_BUILD_DONE,$(BUILD)/sim/$*.status) \
	  || { tail -n 20 $(BUILD)/sim/$*.log; echo "build $* failed, log in $(BUILD)/sim/$*.log"; exit 1; }
	@touch $@

# TEST ORDER
# Tests start longest first, by the times of dv/tests/times.tsv (see make test-order). A test
# without a time there takes the longest time of its build, and one whose build has none starts
# ahead of the others.
TEST_TIMES := dv/tests/times.tsv
TEST_ORDER := $(shell python3 dv/scripts/test_order.py $(TEST_TIMES) \
  $(foreach t,$(TESTS),$(t)=$(SIM_BUILD_OF_$(t))))
TIMED := python3 dv/scripts/timed.py

# Every build is made before the first test starts, because make runs a test that waited for its
# build out of the order given. The runs of a failed build still start, and fail in their own
# build, and a failed build fails make test.
test:
	@$(MAKE) --no-print-directory sim-builds; built=$$?; \
	  $(MAKE) --no-print-directory SIM_BUILT=1 test-runs && exit $$built

regress:
	@$(MAKE) --no-print-directory TIER=regress test

test-runs: $(addprefix $(BUILD)/test/,$(addsuffix .rc,$(filter $(RUN_TESTS),$(TEST_ORDER))))
	@dv/scripts/summary.sh $(BUILD)/test "$(RUN_TESTS)" "$(KNOWN_FAIL)" \
	  "$(filter-out $(RUN_TESTS),$(TESTS))"

# A test run alone makes its build first. The build is an order-only prerequisite, so that the
# tests of a build made earlier run again.
.SECONDEXPANSION:
$(BUILD)/test/%.rc: FORCE | $$(if $$(SIM_BUILT),,$$(if $$(SIM_CACHED_$$*),$(BUILD)/sim/$$(SIM_BUILD_OF_$$*).built))
	@mkdir -p $(BUILD)/test/$*
	@echo "run $*"
	@$(TIMED) $(BUILD)/test/$*.time $(SIM) $(SIM_FLAGS) $(call SIM_CACHE,$(SIM_CACHE_DIR)) \
	  $(addprefix -f ,$(BENCH_$*)) --top $(TOP_$*) --seed $(or $(SEED_$*),$(SEED)) $(ARGS_$*) \
	  $(SIM_RUN_LIMIT) $(call SIM_STATUS,$(BUILD)/test/$*.status) \
	  > $(BUILD)/test/$*.log 2>&1; echo $$? > $(BUILD)/test/$*.rc

# TEST TIMES
# Build and run times of the last make test (or, with TIER=regress, make regress), by test, as a
# table for the documents and as the order file. Both fail on a test of the tier without a time,
# and TIMES_PARTIAL=1 lists such tests instead. The order file keeps the old time of every test
# without a new one, so that make test-order after make test loses no time of make regress.
test-times: $(BUILD)/test/builds.tsv
	@python3 dv/scripts/test_times.py --build $(BUILD) --builds $< --rst $(BUILD)/test_times.rst \
	  $(if $(TIMES_PARTIAL),--partial)
	@cat $(BUILD)/test_times.rst

test-order: $(BUILD)/test/builds.tsv
	@python3 dv/scripts/test_times.py --build $(BUILD) --builds $< --order $(TEST_TIMES) \
	  --keep $(if $(TIMES_PARTIAL),--partial)

$(BUILD)/test/builds.tsv: FORCE
	@mkdir -p $(@D)
	@: > $@
	@$(foreach t,$(RUN_TESTS),printf '%s\t%s\t%s\n' '$(t)' '$(if $(SIM_CACHED_$(t)),$(SIM_BUILD_OF_$(t)))' \
	  '$(BENCH_$(t)) $(TOP_$(t)) $(call sim_build_options,$(ARGS_$(t)))' >> $@;)

# FUNCTIONAL COVERAGE
# Merges the cover lines of the logs that make test (or make regress, with TIER=regress) left,
# so run that first. It fails on a missing log, on a cover line it cannot read, or when no log
# holds a cover line. FCOV_LOGS takes the logs of another run (those of make coverage, which
# runs the whole suite, are in $(COV_DIR)/tests and want TIER=regress), and FCOV_TESTS names a
# subset for a partial table.
FCOV_LOGS ?= $(BUILD)/test
FCOV_TESTS ?= $(RUN_TESTS)

fcov:
	@mkdir -p $(BUILD)/fcov
	@python3 dv/scripts/fcov.py --logs $(FCOV_LOGS) --out $(BUILD)/fcov/bins.rst $(FCOV_TESTS)

# SYNTHESIS
# The full-size array at the slow corner of the ASAP7 platform, outside CI. The settings are
# those of the layout flow (syn/config.mk). The summary fails on a missing or unread report, on
# a negative worst setup slack and on any path from an input port to an output port.
include syn/config.mk
SYNTH_DIR := $(BUILD)/synth
SYNTH_THREADS ?= 4
SYN_SETTINGS = SYN_SOURCES="$(VERILOG_FILES)" SYN_INCLUDES="$(VERILOG_INCLUDE_DIRS)" \
  SYN_LIBS="$(EUF_WC_CELL_LIBS)" SYN_MACRO_LIBS="$(ADDITIONAL_LIBS)" SYN_TECH_LEF="$(EUF_TECH_LEF)" \
  SYN_SDC="$(SDC_FILE)" SYN_DONT_USE="$(EUF_DONT_USE)" SYN_THREADS=$(SYNTH_THREADS)

synth:
	@mkdir -p $(SYNTH_DIR)
	@echo "synthesis of $(DESIGN_NAME), log in $(SYNTH_DIR)/synth.log"
	@SYN_TOP=$(DESIGN_NAME) SYN_PARAMS="$(VERILOG_TOP_PARAMS)" SYN_OUT=$(SYNTH_DIR) $(SYN_SETTINGS) \
	  EUF_IDEAL_RESET=1 $(SYNTH) > $(SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -n 20 $(SYNTH_DIR)/synth.log; exit 1; }
	@$(SYNTH_SUMMARY) --fail-on-setup --fail-on-port-paths $(SYNTH_DIR) > $(SYNTH_DIR)/summary.txt \
	  || { cat $(SYNTH_DIR)/summary.txt; exit 1; }
	@cat $(SYNTH_DIR)/summary.txt

# UNIT SYNTHESIS
# One unit, SYNTH_UNIT with the parameters SYNTH_UNIT_PARAMS (name and value pairs), under the
# constraints of the array, outside CI. Every port takes the budget of an array port and the
# reset is timed as an input, so a path from a port is an estimate, and the summary judges no
# figure.
SYNTH_UNIT ?= euf_rfi
SYNTH_UNIT_PARAMS ?= P 16
SYNTH_UNIT_DIR = $(BUILD)/synth_unit/$(subst $(space),_,$(strip $(SYNTH_UNIT) $(SYNTH_UNIT_PARAMS)))

synth-unit:
	@mkdir -p $(SYNTH_UNIT_DIR)
	@echo "synthesis of $(SYNTH_UNIT) ($(SYNTH_UNIT_PARAMS)), log in $(SYNTH_UNIT_DIR)/synth.log"
	@SYN_TOP=$(SYNTH_UNIT) SYN_PARAMS="$(SYNTH_UNIT_PARAMS)" SYN_OUT=$(SYNTH_UNIT_DIR) $(SYN_SETTINGS) \
	  $(SYNTH) > $(SYNTH_UNIT_DIR)/synth.log 2>&1 \
	  || { tail -n 20 $(SYNTH_UNIT_DIR)/synth.log; exit 1; }
	@$(SYNTH_SUMMARY) $(SYNTH_UNIT_DIR) > $(SYNTH_UNIT_DIR)/summary.txt \
	  || { cat $(SYNTH_UNIT_DIR)/summary.txt; exit 1; }
	@cat $(SYNTH_UNIT_DIR)/summary.txt

# LAYOUT SYNTHESIS
# The 2x2 array for the layout flow, by the same script, settings and constraints as make synth,
# with the array size of rtl/euf_top_2x2.f. The inner stages are kept for equivalence checking.
# The summary fails on any path from an input port to an output port. Its setup slack is taken
# before the layout's repair and is judged after layout, by make pnr.
PNR_SYNTH_DIR := $(BUILD)/pnr/synth

pnr-synth: $(PNR_SYNTH_DIR)/summary.txt

$(PNR_SYNTH_DIR)/summary.txt: $(VERILOG_FILES) $(SDC_FILE) syn/config.mk rtl/euf_top_2x2.f tools/synth.tcl
	@mkdir -p $(PNR_SYNTH_DIR)
	@echo "synthesis of the 2x2 $(DESIGN_NAME), log in $(PNR_SYNTH_DIR)/synth.log"
	@SYN_TOP=$(DESIGN_NAME) SYN_PARAMS="$(EUF_PNR_PARAMS)" SYN_OUT=$(PNR_SYNTH_DIR) $(SYN_SETTINGS) \
	  SYN_STAGES=$(abspath $(PNR_SYNTH_DIR))/stages \
	  EUF_IDEAL_RESET=1 $(SYNTH) > $(PNR_SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -n 20 $(PNR_SYNTH_DIR)/synth.log; exit 1; }
	@$(SYNTH_SUMMARY) --fail-on-port-paths $(PNR_SYNTH_DIR) > $(PNR_SYNTH_DIR)/summary.tmp \
	  || { cat $(PNR_SYNTH_DIR)/summary.tmp; exit 1; }
	@mv $(PNR_SYNTH_DIR)/summary.tmp $@
	@cat $@

# LAYOUT
# The stock flow takes the 2x2 netlist from the floorplan to GDS in its own folder, outside
# the repository. Its synthesis stages are skipped by naming their outputs as old (-o), which
# would also keep the stages after them from a run on an older netlist, so every run starts in
# an empty folder. The summary fails on negative setup or hold slack at WC or BC, on a path
# from an input port to an output port at either corner, on an unrouted net, and on a DRC or
# antenna violation of the router.
PNR_DIR := $(BUILD)/pnr
PNR_FLOW_DIR := $(PNR_DIR)/flow
PNR_RESULTS = $(abspath $(PNR_FLOW_DIR))/results/$(PLATFORM)/$(DESIGN_NAME)/base
PNR_REPORTS = $(abspath $(PNR_FLOW_DIR))/reports/$(PLATFORM)/$(DESIGN_NAME)/base
PNR_LOGS = $(abspath $(PNR_FLOW_DIR))/logs/$(PLATFORM)/$(DESIGN_NAME)/base
PNR_CORES ?= 4

pnr: pnr-synth
	@rm -rf $(PNR_FLOW_DIR)
	@mkdir -p $(PNR_RESULTS)
	@cp -p $(PNR_SYNTH_DIR)/netlist.v $(PNR_RESULTS)/1_2_yosys.v
	@cp -p $(SDC_FILE) $(PNR_RESULTS)/1_2_yosys.sdc
	@echo "layout of the 2x2 $(DESIGN_NAME), log in $(PNR_DIR)/flow.log"
	@$(MAKE) -C $(PNR_FLOW_DIR) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/pnr/config.mk) \
	  NUM_CORES=$(PNR_CORES) SYNTH_NETLIST_FILES=$(abspath $(PNR_SYNTH_DIR))/netlist.v $(PNR_FLOW_TOOL) \
	  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc > $(PNR_DIR)/flow.log 2>&1 \
	  || { tail -n 30 $(PNR_DIR)/flow.log; exit 1; }
	@syn/pnr/summary.py $(PNR_REPORTS) $(PNR_LOGS) $(PNR_RESULTS) > $(PNR_DIR)/summary.txt \
	  || { cat $(PNR_DIR)/summary.txt; exit 1; }
	@cat $(PNR_DIR)/summary.txt

# GATE LEVEL
# Outside CI, after make pnr. Equivalence checking proves the synthesized and the routed 2x2
# netlists equal to the RTL. The routed netlist then drives every output of a build copy of the
# array top and runs the end-to-end test at 2x2 from unknown values, with the platform's cell
# models and the macro models of dv/gates. The RTL array stays in the copy for the bench's
# observation points, and a watcher compares the two and checks that every control output of
# the netlist is known once reset is released.
GATES_DIR := $(BUILD)/gates
GATE_TEST_ARGS := +define+EUF_TB_MESH_X=2 +define+EUF_TB_MESH_Y=2 +TEST=e2e
GATE_SEED ?= 1
GATE_NETLIST = $(PNR_RESULTS)/6_final.v
GATE_CELL_MODELS = $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*RVT*.v))
GATE_RTL_FILES = $(filter-out %/euf_top.v,$(EUF_RTL_FILES))
# The checker gives the synthesis hints a share of its wall budget. At 7,200 s that share ran
# out on the 2x2 array and the run ended without an answer, so the budget is 14,400 s.
EQUIV_SETTINGS = EQ_TOP=$(DESIGN_NAME) EQ_SOURCES="$(VERILOG_FILES)" \
  EQ_INCLUDES="$(VERILOG_INCLUDE_DIRS)" EQ_PARAMS="$(EUF_PNR_PARAMS)" \
  EQ_LIBS="$(EUF_WC_CELL_LIBS) $(ADDITIONAL_LIBS)" EQ_BOXES="$(EUF_MACROS)" \
  EQ_HINTS=$(abspath $(PNR_SYNTH_DIR))/stages EQ_BUDGET_S=14400

gates: gates-equiv gates-sim

$(GATE_NETLIST):
	@echo "no routed netlist in $(PNR_RESULTS): run make pnr first"; exit 1

gates-equiv: gates-equiv-synth gates-equiv-routed

gates-equiv-synth: pnr-synth
	@$(EQUIV_SETTINGS) EQ_NETLIST=$(PNR_SYNTH_DIR)/netlist.v EQ_DIR=$(GATES_DIR)/equiv_synth $(EQUIV)

gates-equiv-routed: pnr-synth $(GATE_NETLIST)
	@$(EQUIV_SETTINGS) EQ_NETLIST=$(GATE_NETLIST) EQ_DIR=$(GATES_DIR)/equiv_routed $(EQUIV)

gates-sim: $(GATE_NETLIST)
	@mkdir -p $(GATES_DIR)
	@python3 dv/scripts/gate_top.py --top rtl/top/euf_top.v --netlist-module $(DESIGN_NAME)_routed \
	  --params $(EUF_PNR_PARAMS) --out $(GATES_DIR)/euf_top.v
	@sed 's/^module $(DESIGN_NAME)\([ (]\)/module $(DESIGN_NAME)_routed\1/' $(GATE_NETLIST) \
	  > $(GATES_DIR)/$(DESIGN_NAME)_routed.v
	@grep -q '^module $(DESIGN_NAME)_routed' $(GATES_DIR)/$(DESIGN_NAME)_routed.v \
	  || { echo "no module $(DESIGN_NAME) in $(GATE_NETLIST)"; exit 1; }
	@{ grep -v '^-f rtl/euf_top.f' dv/tb/top/top.f | grep -v '^dv/tb/top/tb_top.sv'; \
	  printf '%s\n' $(GATE_RTL_FILES) $(abspath $(GATES_DIR))/euf_top.v $(GATE_CELL_MODELS) \
	  dv/gates/fakeram7_256x256.v dv/gates/fakeram7_64x256.v dv/gates/fakeram7_2048x39.v \
	  dv/gates/euf_gate_watch.sv \
	  $(abspath $(GATES_DIR))/$(DESIGN_NAME)_routed.v dv/tb/top/tb_top.sv; } > $(GATES_DIR)/gates.f
	@echo "gate-level test, log in $(GATES_DIR)/sim.log"
	@$(SIM) $(SIM_FLAGS) $(GATE_SIM_FLAGS) -f $(GATES_DIR)/gates.f --top tb_top --seed $(GATE_SEED) \
	  $(GATE_TEST_ARGS) > $(GATES_DIR)/sim.log 2>&1; echo $$? > $(GATES_DIR)/sim.rc
	@dv/scripts/gate_summary.sh $(GATES_DIR)/sim.log $(GATES_DIR)/sim.rc

# MUTANTS
# Each deliberate test bug runs on its own copy of the tree, and the equivalence jobs of the
# proved rows run beside the rows. Every row and every job is a target of its own, so they take
# the job slots of the make that runs them. In one make with make test they fill the slots
# that the tests leave idle. A make without a job limit runs them in MUTANT_JOBS slots, and
# MUTANT_JOBS given on the command line always sets the slots. The equivalence jobs start first,
# because each takes longer than any row.
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_IDS := $(shell grep -v '^\#' $(MUTANT_TABLE) | tail -n +2 | cut -f1)
MUTANT_PROOFS := $(shell tail -q -n +2 dv/mutants/waivers.tsv dv/mutants/known.tsv | cut -f1)
MUTANT_JOBS ?= $(shell nproc)
MUTANT_DIR := $(BUILD)/mutants
mutant_slots = $(if $(or $(filter command line,$(origin MUTANT_JOBS)),$(if $(filter --jobserver-auth=%,$(MAKEFLAGS)),,yes)),-j$(MUTANT_JOBS))

.PHONY: mutant-runs mutant-tests mutant-picks mutant-picks-write
mutants:
	@rm -rf $(MUTANT_DIR)
	@mkdir -p $(MUTANT_DIR)/row $(MUTANT_DIR)/proof $(MUTANT_DIR)/times
	@date +%s > $(MUTANT_DIR)/start
	+@$(MAKE) --no-print-directory $(mutant_slots) mutant-runs
	@dv/mutants/collect.sh $(MUTANT_DIR) "$(MUTANT_IDS)" "$(MUTANT_PROOFS)"
	@cat $(MUTANT_DIR)/results.tsv $(MUTANT_DIR)/proofs.tsv
	@dv/mutants/times.py $(MUTANT_DIR)
	@dv/mutants/summary.sh $(MUTANT_DIR)/results.tsv $(MUTANT_DIR)/proofs.tsv

mutant-runs: $(MUTANT_PROOFS:%=$(MUTANT_DIR)/proof/%.tsv) $(MUTANT_IDS:%=$(MUTANT_DIR)/row/%.tsv)

$(MUTANT_DIR)/proof/%.tsv: FORCE
	+@MUTANT_TIMES=$(MUTANT_DIR)/times dv/mutants/prove.sh $* | tail -n +2 > $@.part && mv $@.part $@

$(MUTANT_DIR)/row/%.tsv: FORCE
	+@MUTANT_IDS=$* MUTANT_TIMES=$(MUTANT_DIR)/times dv/mutants/run.sh | tail -n +2 > $@.part \
	  && mv $@.part $@

# The fastest killing test of each row, into dv/mutants/picks.tsv (MUTANT_PICK takes the rows and
# options of pick.py). mutant-picks-write then sets the test column of the table from that file.
mutant-picks:
	@python3 dv/mutants/pick.py $(MUTANT_PICK)

mutant-picks-write:
	@python3 dv/mutants/pick.py --write

# Every test with its bench files and build, for dv/mutants/pick.py.
mutant-tests:
	@$(foreach t,$(TESTS),printf '%s\t%s\t%s\n' '$(t)' '$(BENCH_$(t))' \
	  '$(if $(SIM_CACHED_$(t)),$(SIM_BUILD_OF_$(t)))';)

# COVERAGE
# Line and branch coverage of every test of the suite under Verilator, outside CI. Each bench
# builds once per compile option, and the simulator's random start state maps to Verilator's
# random reset. COV_ONLY names a subset of tests for a quick look, and coverage-report redoes
# the figures from the runs already made.
COV_DIR := $(BUILD)/coverage
COV_JOBS ?= 4
COV_SCRIPT = python3 dv/scripts/coverage.py --tests $(COV_DIR)/tests.tsv --out $(COV_DIR) \
  --known "$(KNOWN_FAIL)" $(if $(COV_ONLY),--only "$(COV_ONLY)")

coverage: $(COV_DIR)/tests.tsv $(NUMPY_CASES) $(RFI_NUMPY_CASES)
	$(COV_SCRIPT) --jobs $(COV_JOBS)

coverage-report: $(COV_DIR)/tests.tsv
	$(COV_SCRIPT) --report

$(COV_DIR)/tests.tsv: SIM_RANDOM_STATE = +verilator+rand+reset+2 +verilator+seed+$(1)
$(COV_DIR)/tests.tsv: FORCE
	@mkdir -p $(@D)
	@: > $@
	@$(foreach t,$(TESTS),printf '%s\t%s\t%s\t%s\t%s\n' '$(t)' '$(BENCH_$(t))' '$(TOP_$(t))' \
	  '$(or $(SEED_$(t)),$(SEED))' '$(ARGS_$(t))' >> $@;)

# FORMAL PROOFS
# Every job in dv/formal runs on the 2x2 array, in parallel, and each must end PASS.
# formal-mutants applies each deliberate test bug of dv/formal/mutants.tsv to its own copy of
# the tree and passes only if the bug's job fails on it.
formal:
	@FORMAL="$(FORMAL)" dv/formal/run.sh $(BUILD)/formal

formal-mutants:
	@FORMAL="$(FORMAL)" dv/formal/mutants.sh $(BUILD)/formal_mutants

# PROTOCOL MODELS
model:
	model/run.sh $(BUILD)/model

clean:
	rm -rf $(BUILD)

FORCE:
