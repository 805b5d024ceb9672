# Commands of the team's tools. Every other file refers to them only through these variables.

# SIMULATION
SIM := poppy sim
SIM_FLAGS := --threads 1 -W no-all
SIM_RANDOM_STATE = --two-state=random:$(1) --two-state-module $(2)

# ELABORATION AND LINT BY SYNTHESIS
ELAB := gatesyn lint --rules chip --no-latches --blackbox euf_cg

# VERSIONS
TOOL_VERSIONS := poppy --version; gatesyn --version; laypnr -version; eqcheck --version

# PRESENCE
TOOL_COMMANDS := poppy gatesyn verilator slang verible-verilog-format
