# Staging case for the slot view arms that only a random start state reaches.

# The closest a first word and the next announcement of its slot can come, both staging sizes
TESTS += stg_take_next stg_take_next_small
BENCH_stg_take_next := dv/tb/stg/stg.f
TOP_stg_take_next := tb_stg
ARGS_stg_take_next := +CASE=take_next
BENCH_stg_take_next_small := dv/tb/stg/stg.f
TOP_stg_take_next_small := tb_stg
ARGS_stg_take_next_small := -G STG_BYTES=8192 +CASE=take_next
