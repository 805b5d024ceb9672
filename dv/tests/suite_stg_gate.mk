# Staging case with the staging clock closed at random in every cycle without a wake
# (Design review, row S-16), both staging sizes.
TESTS += stg_gate_random stg_gate_random_small
BENCH_stg_gate_random := dv/tb/stg/stg.f
TOP_stg_gate_random := tb_stg
ARGS_stg_gate_random := +CASE=gate_random
BENCH_stg_gate_random_small := dv/tb/stg/stg.f
TOP_stg_gate_random_small := tb_stg
ARGS_stg_gate_random_small := -G STG_BYTES=8192 +CASE=gate_random
