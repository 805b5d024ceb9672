# Eufaula-CT build: lint, test, elab, formal and model.

include tools/tools.mk

BUILD ?= build
RTL_F := rtl/euf_top.f
INC := +incdir+rtl/include
SEED ?= 1

.PHONY: all lint test elab formal formal-mutants model mutants synth clean tools-check tool-versions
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
# Each entry names a bench file list, its top and its plusargs. A test passes only when the
# simulator exits 0 and the bench printed its closing "N passed, 0 failed" line.
include dv/tests/suite.mk

test: $(TESTS:%=$(BUILD)/test/%.rc)
	@dv/scripts/summary.sh $(BUILD)/test "$(TESTS)" "$(KNOWN_FAIL)"

$(BUILD)/test/%.rc: FORCE
	@mkdir -p $(BUILD)/test/$*
	@echo "run $*"
	@$(SIM) $(SIM_FLAGS) $(addprefix -f ,$(BENCH_$*)) --top $(TOP_$*) --seed $(or $(SEED_$*),$(SEED)) $(ARGS_$*) \
	  > $(BUILD)/test/$*.log 2>&1; echo $$? > $(BUILD)/test/$*.rc

# SYNTHESIS
# The full-size array at the slow corner of the ASAP7 platform, outside CI. The settings are
# those of the layout flow (syn/config.mk); the summary fails on a missing or unread report.
include syn/config.mk
SYNTH_DIR := $(BUILD)/synth
SYNTH_THREADS ?= 4

synth:
	@mkdir -p $(SYNTH_DIR)
	@echo "synthesis of $(DESIGN_NAME), log in $(SYNTH_DIR)/synth.log"
	@SYN_TOP=$(DESIGN_NAME) SYN_SOURCES="$(VERILOG_FILES)" SYN_INCLUDES="$(VERILOG_INCLUDE_DIRS)" \
	  SYN_PARAMS="$(VERILOG_TOP_PARAMS)" SYN_LIBS="$(EUF_WC_CELL_LIBS)" \
	  SYN_MACRO_LIBS="$(ADDITIONAL_LIBS)" SYN_TECH_LEF="$(EUF_TECH_LEF)" SYN_SDC="$(SDC_FILE)" \
	  SYN_DONT_USE="$(EUF_DONT_USE)" SYN_THREADS=$(SYNTH_THREADS) SYN_OUT=$(SYNTH_DIR) \
	  EUF_IDEAL_RESET=1 $(SYNTH) > $(SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -n 20 $(SYNTH_DIR)/synth.log; exit 1; }
	@$(SYNTH_SUMMARY) $(SYNTH_DIR) > $(SYNTH_DIR)/summary.txt \
	  || { cat $(SYNTH_DIR)/summary.txt; exit 1; }
	@cat $(SYNTH_DIR)/summary.txt

# MUTANTS
# Each deliberate test bug runs on its own copy of the tree; the rows run in parallel.
MUTANT_IDS := $(shell grep -v '^\#' dv/mutants/mutants.tsv | tail -n +2 | cut -f1)

mutants:
	@mkdir -p $(BUILD)/mutants
	@printf 'id\tresult\ttest\n' > $(BUILD)/mutants/results.tsv
	@echo $(MUTANT_IDS) | tr ' ' '\n' | xargs -P $(shell nproc) -I{} sh -c \
	  'MUTANT_IDS={} dv/mutants/run.sh | tail -n +2' >> $(BUILD)/mutants/results.tsv
	@{ head -n 1 $(BUILD)/mutants/results.tsv; tail -n +2 $(BUILD)/mutants/results.tsv | sort; } \
	  > $(BUILD)/mutants/sorted.tsv && mv $(BUILD)/mutants/sorted.tsv $(BUILD)/mutants/results.tsv
	@cat $(BUILD)/mutants/results.tsv
	@dv/mutants/prove.sh > $(BUILD)/mutants/proofs.tsv
	@cat $(BUILD)/mutants/proofs.tsv
	@dv/mutants/summary.sh $(BUILD)/mutants/results.tsv $(BUILD)/mutants/proofs.tsv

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
