# Tests aimed at the weaknesses that the known issues list.

# A gated router input buffer woken by VN0 flits.
TESTS += rtr_gate_wake
BENCH_rtr_gate_wake := dv/tb/rtr/rtr.f
TOP_rtr_gate_wake := tb_rtr
ARGS_rtr_gate_wake := +PATTERN=gate_wake +SEED=1
