# Commands of the team's tools. Every other file refers to them only through these variables.

# SIMULATION
SIM := poppy sim
SIM_FLAGS := --threads 1 -W no-all
SIM_RANDOM_STATE = --two-state=random:$(1) --two-state-module $(2)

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
PNR_FLOW_TOOL := OPENROAD_EXE=$(or $(shell command -v laypnr),/missing/laypnr)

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
