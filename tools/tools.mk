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

# FORMAL PROOFS
# Runs one proof job file; the caller adds the work folder (-d DIR) and the job file.
FORMAL := sby -f

# VERSIONS
TOOL_VERSIONS := poppy --version; gatesyn --version; laypnr -version; eqcheck --version

# PRESENCE
TOOL_COMMANDS := poppy gatesyn verilator slang verible-verilog-format eqy sby yosys-smtbmc yices-smt2
