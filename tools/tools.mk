# Commands of the team's tools. Every other file refers to them only through these variables.

# SIMULATION
SIM := poppy sim
SIM_FLAGS := --threads 1 -W no-all
SIM_RANDOM_STATE = --two-state=random:$(1) --two-state-module $(2)

# BUILD ONCE, RUN MANY
# The simulator keeps a build in its cache folder under a key made of the build options, so a
# run with the same options starts from it whatever its plusargs, seed and file names. The key
# holds whether a time limit and a status file are given, though not their values, so the build
# and every run carry both. SIM_BUILD stops at time 0, SIM_BUILD_DONE reads from its status
# file that it got there, and SIM_RUN_LIMIT lies far beyond any test, whose own cycle watchdog ends a hang.
SIM_CACHE = --cache $(1)
SIM_STATUS = --status $(1) --status-ended
SIM_RUN_LIMIT := -timeout 1000000000000000000
SIM_BUILD = $(SIM) $(SIM_FLAGS) $(call SIM_CACHE,$(1)) $(2) -timeout 0 $(call SIM_STATUS,$(3))
SIM_BUILD_DONE = tail -n 1 $(1) 2>/dev/null | grep -q '^timeout 0$$'
# Options that belong to the build, as patterns of words, and the options among them that take
# their value as the next word. A run from a random start state is a trial that the cache does
# not keep, so it is built by its own run as before.
SIM_BUILD_OPTIONS := -G% -pvalue+% +define+% -D% -define% -U% +incdir+% -I% -incdir% -isystem% \
  --two-state% -initreg% --x-initial% --timescale% -timescale% +timescale+%
SIM_BUILD_PAIRED := -G -define -D -U -I -incdir -isystem -initreg --x-initial --two-state-module \
  --two-state-scope --timescale -timescale
SIM_UNCACHED := --two-state%

# ELABORATION AND LINT BY SYNTHESIS
ELAB := gatesyn lint --rules chip --no-latches --blackbox euf_cg

# SYNTHESIS
# SYNTH runs tools/synth.tcl with the SYN_ settings in its environment and leaves the netlist
# and the reports in SYN_OUT. SYNTH_SUMMARY turns the reports into one summary file.
SYNTH := gatesyn tools/synth.tcl
SYNTH_SUMMARY := tools/synth_summary.py

# LAYOUT
# The stock flow runs every step in the layout tool, which takes OpenROAD's commands. Where the
# tool is missing, the flow fails at its first step rather than fall back to OpenROAD.
# Every step that loads the design first sources tools/pnr_align.tcl, which has the tool time
# the port clocks from the arrival of clk at the registers, so the port budgets follow the tree
# that this run builds (syn/README.rst, section Budgets). The tool's own flow variable for it
# (PNR_ALIGN_VIRTUAL_CLOCKS) is not read by the stock flow's scripts.
PNR_ALIGN_HOOK := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))/pnr_align.tcl
PNR_ALIGN_STEPS := FLOORPLAN MACRO_PLACE TAPCELL PDN GLOBAL_PLACE_SKIP_IO IO_PLACEMENT GLOBAL_PLACE \
  RESIZE DETAIL_PLACE REPAIR_TIMING_POST_PLACE CTS GLOBAL_ROUTE DETAIL_ROUTE FILLCELL FINAL_REPORT
PNR_FLOW_TOOL := OPENROAD_EXE=$(or $(shell command -v laypnr),/missing/laypnr) \
  $(foreach step,$(PNR_ALIGN_STEPS),PRE_$(step)_TCL=$(PNR_ALIGN_HOOK))

# EQUIVALENCE
# EQUIV runs tools/equiv.sh with the EQ_ settings in its environment; it passes on exit 0 only.
EQUIV := tools/equiv.sh

# GATE-LEVEL SIMULATION
# Cell models run without their timing.
GATE_SIM_FLAGS := -nospecify

# FORMAL PROOFS
# Runs one proof job file; the caller adds the work folder (-d DIR) and the job file.
FORMAL := sby -f

# VERSIONS
TOOL_VERSIONS := poppy --version; gatesyn --version; laypnr -version; eqcheck --version

# PRESENCE
TOOL_COMMANDS := poppy gatesyn verilator verilator_coverage slang verible-verilog-format eqy sby yosys-smtbmc yices-smt2
