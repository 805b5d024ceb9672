# Test suite: bench file lists, tops and plusargs per test.

TESTS :=
KNOWN_FAIL :=

# ROUTER
TESTS += rtr_all_a rtr_all_b rtr_all_c
BENCH_rtr_all_a := dv/tb/rtr/rtr.f
TOP_rtr_all_a := tb_rtr
ARGS_rtr_all_a := +PATTERN=all +SEED=1
BENCH_rtr_all_b := dv/tb/rtr/rtr.f
TOP_rtr_all_b := tb_rtr
ARGS_rtr_all_b := +PATTERN=all +SEED=2
BENCH_rtr_all_c := dv/tb/rtr/rtr.f
TOP_rtr_all_c := tb_rtr
ARGS_rtr_all_c := +PATTERN=all +SEED=3
